// One-read one-write RAM checks

module pxt_ram_1r1w_chk #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 8
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(Depth)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(Depth)-1:0] rd_addr
);

  // The RAM has no reset: checks start once the enables are known
  logic started_q = 1'b0;
  always @(posedge clk) begin
    if (!$isunknown({wr_en, rd_en})) begin
      started_q <= 1'b1;
    end
  end

  a_no_rw_same_addr : assert property (@(posedge clk)
      wr_en && rd_en |-> wr_addr != rd_addr)
    else $error("pxt_ram_1r1w_chk %m: read of address %0d while it is written", rd_addr);

  a_wr_addr_range : assert property (@(posedge clk)
      wr_en |-> wr_addr < Depth)
    else $error("pxt_ram_1r1w_chk %m: write address %0d past Depth", wr_addr);

  a_rd_addr_range : assert property (@(posedge clk)
      rd_en |-> rd_addr < Depth)
    else $error("pxt_ram_1r1w_chk %m: read address %0d past Depth", rd_addr);

  a_en_known : assert property (@(posedge clk)
      started_q |-> !$isunknown({wr_en, rd_en}))
    else $error("pxt_ram_1r1w_chk %m: X on an enable");

endmodule
