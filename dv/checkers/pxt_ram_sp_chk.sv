// Single-port RAM checks

module pxt_ram_sp_chk #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 8
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(Depth)-1:0] addr
);

  logic started_q = 1'b0;
  always @(posedge clk) begin
    if (!$isunknown(en)) begin
      started_q <= 1'b1;
    end
  end

  a_addr_range : assert property (@(posedge clk)
      en |-> addr < Depth)
    else $error("pxt_ram_sp_chk %m: address %0d past Depth", addr);

  a_en_known : assert property (@(posedge clk)
      started_q |-> !$isunknown(en) && (!en || !$isunknown(we)))
    else $error("pxt_ram_sp_chk %m: X on en or we");

endmodule
