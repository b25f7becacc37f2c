// APB4 master agent on the register port of jice_top (APB clock domain).
//
// write() and read() run one transfer each (setup phase, then access phase until PREADY) and
// compare PSLVERR with the expectation of the caller; prot is their PPROT. A semaphore
// serializes transfers from several test threads. A transfer that waits longer than timeout
// cycles for PREADY fails.
class jice_apb_master;

  virtual jice_apb_if       vif;
  semaphore                 lock;
  int unsigned              timeout    = 4000;
  int unsigned              idle_pct   = 0;  // chance of an idle APB cycle before a transfer
  longint unsigned          transfers;
  // PPROT of the transfers: secure unprivileged data access by default (the secure-only
  // registers accept it); bit 1 set makes the transfers non-secure
  bit                 [2:0] prot       = 3'b000;

  function new(virtual jice_apb_if vif);
    this.vif  = vif;
    this.lock = new(1);
    transfers = 0;
  endfunction

  task init();
    vif.cb.psel    <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite  <= 1'b0;
    vif.cb.paddr   <= '0;
    vif.cb.pwdata  <= '0;
    vif.cb.pstrb   <= '0;
    vif.cb.pprot   <= '0;
  endtask

  // One transfer; returns PRDATA and PSLVERR
  task xfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
            output bit slverr);
    int unsigned waited;
    lock.get(1);
    @(vif.cb);
    while (idle_pct != 0 && $urandom_range(99) < idle_pct) @(vif.cb);
    vif.cb.psel    <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite  <= write;
    vif.cb.paddr   <= addr;
    vif.cb.pwdata  <= write ? wdata : 32'($urandom());
    vif.cb.pstrb   <= write ? strb : 4'h0;
    vif.cb.pprot   <= prot;
    @(vif.cb);
    vif.cb.penable <= 1'b1;
    waited = 0;
    do begin
      @(vif.cb);
      waited++;
      if (waited > timeout) begin
        jice_env_report::error($sformatf(
                               "APB %s at 0x%03h: no PREADY in %0d cycles",
                               jice_env_report::pick(
                                 write, "write", "read"
                               ),
                               addr,
                               timeout
                               ));
        break;
      end
    end while (!vif.cb.pready);
    rdata  = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    vif.cb.psel    <= 1'b0;
    vif.cb.penable <= 1'b0;
    transfers++;
    lock.put(1);
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit exp_err = 1'b0, bit [3:0] strb = 4'hf);
    bit [31:0] rdata;
    bit        err;
    xfer(1'b1, addr, data, strb, rdata, err);
    if (err != exp_err) begin
      jice_env_report::error(
        $sformatf("APB write 0x%08h to 0x%03h: PSLVERR %0b, expected %0b", data, addr, err, exp_err
        ));
    end
    jice_env_report::debug(
      $sformatf(
      "APB wr [0x%03h] = 0x%08h%s", addr, data, jice_env_report::pick(err, " (PSLVERR)", "")));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input bit exp_err = 1'b0);
    bit err;
    xfer(1'b0, addr, '0, 4'h0, data, err);
    if (err != exp_err) begin
      jice_env_report::error($sformatf(
                             "APB read of 0x%03h: PSLVERR %0b, expected %0b", addr, err, exp_err));
    end
    jice_env_report::debug(
      $sformatf(
      "APB rd [0x%03h] = 0x%08h%s", addr, data, jice_env_report::pick(err, " (PSLVERR)", "")));
  endtask

  // Read and compare the bits under mask
  task read_check(bit [11:0] addr, bit [31:0] exp, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (exp & mask)) begin
      jice_env_report::error($sformatf(
                             "APB read %s at 0x%03h: got 0x%08h, expected 0x%08h (mask 0x%08h)",
                             what,
                             addr,
                             data,
                             exp,
                             mask
                             ));
    end
  endtask

endclass : jice_apb_master
