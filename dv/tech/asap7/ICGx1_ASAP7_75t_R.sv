// Simulation model of the ASAP7 integrated clock gate ICGx1_ASAP7_75t_R.
//
// From the platform's Liberty view (latch_posedge_precontrol): the internal latch IQ is
// transparent while CLK is low and takes ENA | SE; while CLK is high it holds. GCLK = CLK & IQ,
// so an enable change during the high phase cannot cut or start a pulse. SE is the scan enable.
module ICGx1_ASAP7_75t_R (
  input  logic CLK,
  input  logic ENA,
  input  logic SE,
  output logic GCLK
);

  import jice_asap7_model_pkg::note_instance;

  logic iq;

  always_latch begin
    if (!CLK) begin
      iq = ENA || SE;
    end
  end

  assign GCLK = CLK && iq;

  initial note_instance("ICGx1_ASAP7_75t_R", $sformatf("%m"));

endmodule : ICGx1_ASAP7_75t_R
