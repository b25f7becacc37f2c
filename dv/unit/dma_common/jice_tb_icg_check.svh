// Check of the ASAP7 clock-gate mapping (JICE_ASAP7_CELLS): with it every jice_clk_gate is the
// platform's ICG cell, so the gated register banks of the unit under test run through that cell's
// model (dv/tech/asap7), which must be there. Called once after time 0, when every model has
// noted its instance: models_below fails the test when no ICG model stands below the DUT's scope,
// exact when their number differs from the count of the unit's specification.
class jice_tb_icg_check;

  static function void models_below(string dut_scope);
    int unsigned n_icg;
    n_icg = jice_asap7_model_pkg::count_instances("ICGx1_ASAP7_75t_R", dut_scope);
    if (n_icg == 0) begin
      jice_tb_report::fail($sformatf("JICE_ASAP7_CELLS: no ICG cell model below %s", dut_scope));
    end else begin
      jice_tb_report::info($sformatf(
                           "JICE_ASAP7_CELLS: %0d ICG cell models below %s", n_icg, dut_scope));
    end
  endfunction

  static function void exact(string dut_scope, int unsigned n_exp);
    int unsigned n_icg;
    string       msg;
    n_icg = jice_asap7_model_pkg::count_instances("ICGx1_ASAP7_75t_R", dut_scope);
    msg = $sformatf("JICE_ASAP7_CELLS: %0d ICG cell models below %s", n_icg, dut_scope);
    if (n_icg != n_exp) begin
      jice_tb_report::fail($sformatf("%s, the specification gives %0d", msg, n_exp));
    end else begin
      jice_tb_report::info($sformatf("%s (%0d expected)", msg, n_exp));
    end
  endfunction

endclass : jice_tb_icg_check
