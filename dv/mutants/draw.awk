# Candidate lines of one RTL file for dv/mutants/draw: prints "class<TAB>file:line<TAB>text" for
# every logic line (rules in dv/mutants/draw). Variables: file, pkg (1: package, only function
# bodies count), cw and dw (the control and data words, space separated).
function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }
function parens(s,   o, c) { o = gsub(/\(/, "(", s); c = gsub(/\)/, ")", s); return o - c }
# Class of a target or function name: control when a word is a control word, else datapath when
# a word is a data word, else control
function name_class(lv,   n, w, i, k, parts, m, cls) {
  gsub(/\[[^]]*\]/, "", lv)
  n = split(lv, parts, /[^A-Za-z0-9_]+/)
  cls = "control"
  for (i = 1; i <= n; i++) {
    m = split(parts[i], w, "_")
    if (m > 1 && w[m] ~ /^(d|q|i|o|n|ni)$/) m--
    for (k = 1; k <= m; k++) {
      if ((" " cw " ") ~ (" " tolower(w[k]) " ")) return "control"
      if ((" " dw " ") ~ (" " tolower(w[k]) " ")) cls = "datapath"
    }
  }
  return cls
}
# Position of a case label's colon (depth 0, not "::", before any "=" or "?"), 0 if none
function label_colon(s,   i, c, d) {
  d = 0
  for (i = 1; i <= length(s); i++) {
    c = substr(s, i, 1)
    if (c ~ /[([{]/) d++
    else if (c ~ /[)\]}]/) d--
    else if (d == 0 && (c == "=" || c == "?" || c == ";")) return 0
    else if (d == 0 && c == ":") {
      if (substr(s, i + 1, 1) == ":") { i++; continue }
      return i
    }
  }
  return 0
}
# A function is logic when an argument is a signal (logic, or a type other than the configuration
# record); functions of int, bit and jice_cfg_t arguments only are elaboration-time constants
function func_args(   a) {
  a = fhdr; sub(/^[^(]*\(/, "", a); gsub(/jice_cfg_t/, "", a)
  flogic = (a ~ /(^|[^A-Za-z0-9_])logic([^A-Za-z0-9_]|$)/ || a ~ /[A-Za-z0-9]_[te][ \t]/)
}
function emit(cls) { printf "%s\t%s:%d\t%s\n", cls, file, FNR, text }
BEGIN {
  incomment = 0; skip = 0; depth = 0; infunc = 0; cont = ""
  # block keywords and declarations: not logic
  block_kw = "^(begin|end|else|endcase|endmodule|endgenerate|generate|always_comb|always_ff|" \
             "always_latch|initial|final|default[ \t]*:[ \t]*begin)([^A-Za-z0-9_]|$)"
  decl_kw = "^(logic|wire|reg|bit|int|integer|byte|shortint|longint|genvar|localparam|" \
            "parameter|typedef|input|output|inout|automatic|static|var|import|export|struct|" \
            "enum|union|string|real|time|unsigned|signed)([^A-Za-z0-9_]|$)"
}
{
  text = $0
  sub(/[ \t]+$/, "", text)
  s = $0
  # comments
  if (incomment) { if (s ~ /\*\//) { sub(/^.*\*\//, "", s); incomment = 0 } else next }
  gsub(/\/\*[^*]*\*+([^\/*][^*]*\*+)*\//, "", s)
  if (s ~ /\/\*/) { sub(/\/\*.*$/, "", s); incomment = 1 }
  sub(/\/\/.*$/, "", s)
  t = trim(s)
  if (t == "") next
  # skipped spans: module headers, macro calls, instances, multi-line function headers
  if (skip == 3) { if (t ~ /\}/) skip = 0; next }
  if (skip == 4) {
    fhdr = fhdr " " t; depth += parens(t)
    if (depth <= 0) { skip = 0; func_args() }
    next
  }
  if (skip) {
    depth += parens(t)
    if (depth <= 0 && (skip == 2 || t ~ /;$/)) skip = 0
    next
  }
  # continuation of a statement or condition that spans lines
  if (cont != "") {
    emit(cont)
    if (contkind == "cond") { cdepth += parens(t); if (cdepth <= 0) cont = "" }
    else if (t ~ /;$/) cont = ""
    next
  }
  if (t ~ /^(module|interface)[ \t]/) { skip = 1; depth = parens(t); seen = 0; next }
  if (t ~ /^`/) { depth = parens(t); if (depth > 0) skip = 2; next }
  if (t ~ /^jice_[A-Za-z0-9_]+([ \t]*#|[ \t]+[A-Za-z0-9_]+[ \t]*\()/) {
    depth = parens(t); if (depth > 0 || t !~ /;$/) skip = 1; next
  }
  if (t ~ /^typedef[ \t]/ && t ~ /\{/ && t !~ /\}/) { skip = 3; next }
  if (t ~ /^(function|task)[ \t]/) {
    infunc = 1; fhdr = t
    fname = t; sub(/[ \t]*\(.*$/, "", fname); sub(/^.*[ \t]/, "", fname)
    depth = parens(t); if (depth > 0) skip = 4; else func_args()
    next
  }
  if (t ~ /^end(function|task)/) { infunc = 0; next }
  if (pkg && !infunc) next
  if (infunc && !flogic) next
  # conditions
  if (t ~ /^(end[ \t]+)?(else[ \t]+)?if[ \t]*\(/ || t ~ /^(for|while)[ \t]*\(/ \
      || t ~ /^((unique0?|priority)[ \t]+)?case[zx]?[ \t]*\(/) {
    if (t ~ /^if[ \t]*\(![A-Za-z0-9_]*rst_ni\)/) next
    emit("control")
    cdepth = parens(t); if (cdepth > 0) { cont = "control"; contkind = "cond" }
    next
  }
  if (t ~ block_kw || t ~ decl_kw) next
  if (t ~ /^[}) ]/) next
  # case items: a label, then a statement, "begin" or nothing
  stmt = t; item = 0
  c = label_colon(t)
  if (c > 0) { item = 1; stmt = trim(substr(t, c + 1)) }
  sub(/^assign[ \t]+/, "", stmt)
  if (stmt ~ /^return([^A-Za-z0-9_]|$)/) {
    cls = name_class(fname); emit(cls)
    if (t !~ /;$/) { cont = cls; contkind = "stmt" }
    next
  }
  if (match(stmt, /^[A-Za-z_{][A-Za-z0-9_.,' \t{}\[\]:+\-]*[ \t]*<?=[^=]/)) {
    lv = stmt; sub(/[ \t]*<?=[^=].*$/, "", lv)
    rv = stmt; sub(/^[^=]*=[ \t]*/, "", rv); sub(/[ \t]*;$/, "", rv)
    # the register template (x_q <= x_d) and lint sinks (unused_*) hold no logic
    if (lv ~ /^unused/) next
    if (lv ~ /_q$/ && rv == substr(lv, 1, length(lv) - 2) "_d") next
    cls = item ? "control" : name_class(infunc ? fname : lv)
    emit(cls)
    if (t !~ /;$/) { cont = cls; contkind = "stmt" }
    next
  }
  if (item) emit("control")
}
