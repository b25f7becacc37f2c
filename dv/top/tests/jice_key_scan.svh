// Scan of the engine's holding registers for key material, done by the jice_key_scan_*
// modules that jice_key_scan_bind.sv binds into the units and the common cells (read-only
// hierarchical references). A test sets the patterns (128-bit blocks of keys, of the round keys
// of their schedules and of their H powers), calls start() and then wait_done() and gets one
// line per register or storage word that holds a pattern, or a 64-bit half of one, at any bit
// offset. Every pattern is searched in four orders: block order, byte-reversed (bus order),
// bit-reversed (the multiplier's operand order) and bit-reversed within each byte.
// Every scanner registers itself at time 0 (its group, its words and bits per round), so a
// round is complete only when exactly the registered words were scanned: a scanner that does
// not run (a clock that does not toggle, a bind left out of the build) fails the round. Each
// hit is counted for the scanner's group, so a test can require that every group sees a live
// key before it trusts a scan that finds no erased one. present stays 0 when the bind file is
// not in the build, and a test that needs the scan then fails.
class jice_key_scan;

  static bit present = 1'b0;
  static int unsigned round_id = 0;  // incremented by start(); each scanner scans once per id
  static bit pat_set[bit [127:0]];
  static string pat_name[bit [127:0]];
  static bit half_set[bit [63:0]];
  static string half_name[bit [63:0]];
  static string hits[$];
  static string hit_group[$];  // the group of each hit
  static int unsigned group_hits[string];  // hits of each group in this round
  // registered at time 0 by the scanners: words (registers and storage words) and bits per round
  static longint unsigned expected_words = 0;
  static longint unsigned expected_bits = 0;
  static int unsigned group_words[string];
  // scanned in this round
  static longint unsigned instances = 0;
  static longint unsigned bits = 0;

  static function void register(string group, int unsigned words, int unsigned width);
    present = 1'b1;
    expected_words += words;
    expected_bits += longint'(words) * width;
    if (!group_words.exists(group)) group_words[group] = 0;
    group_words[group] += words;
  endfunction

  static function void clear_patterns();
    pat_set.delete();
    pat_name.delete();
    half_set.delete();
    half_name.delete();
  endfunction

  static function bit [127:0] byte_reverse(bit [127:0] v);
    bit [127:0] r;
    for (int unsigned i = 0; i < 16; i++) r[8*i+:8] = v[8*(15-i)+:8];
    return r;
  endfunction

  static function bit [127:0] bit_reverse(bit [127:0] v);
    bit [127:0] r;
    for (int unsigned i = 0; i < 128; i++) r[i] = v[127-i];
    return r;
  endfunction

  static function void add_one(bit [127:0] v, string what);
    pat_set[v]  = 1'b1;
    pat_name[v] = what;
    if (v[63:0] != '0) begin
      half_set[v[63:0]]  = 1'b1;
      half_name[v[63:0]] = {what, ", low 64 bits"};
    end
    if (v[127:64] != '0) begin
      half_set[v[127:64]]  = 1'b1;
      half_name[v[127:64]] = {what, ", high 64 bits"};
    end
  endfunction

  // A pattern in its four orders, and the 64-bit halves of each
  static function void add_pattern(bit [127:0] v, string what);
    if (v == '0) return;
    add_one(v, what);
    add_one(byte_reverse(v), {what, " (byte-reversed)"});
    add_one(bit_reverse(v), {what, " (bit-reversed)"});
    add_one(bit_reverse(byte_reverse(v)), {what, " (bit-reversed in each byte)"});
  endfunction

  // Start a round: every scanner scans at its next falling clock edge
  static function void start();
    hits.delete();
    hit_group.delete();
    group_hits.delete();
    instances = 0;
    bits      = 0;
    round_id++;
  endfunction

  // The round is complete when every registered word was scanned once
  static function bit done();
    return instances >= expected_words;
  endfunction

  // The value v (bit 0 first, n bits) of a register or storage word at where, of group. A whole
  // 128-bit copy is reported in preference to a half; a word under 64 bits cannot hold either.
  static function void scan_bits(string where, string group, const ref bit v[$]);
    bit [127:0] win;
    string      half_hit;
    instances++;
    bits += v.size();
    if (v.size() < 64) return;
    win      = '0;
    half_hit = "";
    for (int unsigned i = 0; i < v.size(); i++) begin
      win = {v[i], win[127:1]};
      if (i >= 127 && pat_set.exists(win)) begin
        add_hit(group, $sformatf("%s holds %s at bit %0d", where, pat_name[win], i - 127));
        return;
      end
      if (i >= 63 && half_hit == "" && half_set.exists(win[127:64])) begin
        half_hit = $sformatf("%s holds %s at bit %0d", where, half_name[win[127:64]], i - 63);
      end
    end
    if (half_hit != "") add_hit(group, half_hit);
  endfunction

  static function void add_hit(string group, string line);
    hits.push_back({"[", group, "] ", line});
    hit_group.push_back(group);
    if (!group_hits.exists(group)) group_hits[group] = 0;
    group_hits[group]++;
  endfunction

endclass : jice_key_scan
