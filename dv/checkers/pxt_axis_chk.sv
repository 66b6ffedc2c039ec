// AXI4-Stream handshake checker

module pxt_axis_chk #(
    parameter int unsigned Width = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] data
);

  // Hold valid and payload until ready
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("pxt_axis_chk %m: valid dropped before ready");

  a_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("pxt_axis_chk %m: payload changed before ready");

  // Keep the handshake known out of reset
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("pxt_axis_chk %m: X on valid");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
  else $error("pxt_axis_chk %m: X on ready");

endmodule
