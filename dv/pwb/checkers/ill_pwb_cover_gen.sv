// Beamformer receive generator cover points

`include "ill_pwb_defs.vh"

module ill_pwb_cover_gen (
    input logic aclk,
    input logic step_enable,
    input logic step_init,
    input logic [$clog2(`ILL_PWB_STEPS)-1:0] step,
    input logic outside,
    input logic [`ILL_PWB_ESTIMATE_W-1:0] estimate,
    input logic raise
);

  localparam int LAST_STEP = `ILL_PWB_STEPS - 1;
  localparam int LAST_INDEX = `ILL_PWB_APOD_ENTRIES - 1;

  // Index that the row moving on now will take
  int index;

  assign index = int'(estimate) + int'(raise);

  // The generator has no reset, and step_enable carries its row's valid, which is reset

  receive_step_0 :
  cover property (@(posedge aclk) step_enable && !step_init && (step == 0));

  receive_step_8 :
  cover property (@(posedge aclk) step_enable && !step_init && (int'(step) == LAST_STEP));

  apodization_index_31 :
  cover property (@(posedge aclk) step_enable && !outside && (index == LAST_INDEX));

  apodization_index_outside :
  cover property (@(posedge aclk) step_enable && outside);

endmodule
