// Lint and elaboration wrapper for the common library: one instance of
// each storage mapping (flops, each macro family, tiling in width and
// depth), so that lint and synthesis lint see every generate branch that the
// units may reach. Not part of the product.

module pxt_common_lint (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic [63:0] in_data,
    input  logic        out_ready,
    input  logic        en,
    input  logic        we,
    input  logic [10:0] addr,
    output logic [63:0] sum
);

  logic rst_sync_n;
  logic [5:0] vout;
  logic [5:0] rdy;
  logic [63:0] d0, d1, d2, d3, d4, d5, d6, d7, d8, d9;
  logic [7:0] c0;
  logic [1:0] c1;
  logic [2:0] c2;
  logic [7:0] c3;

  pxt_reset_sync u_rs (.clk(clk), .rst_n(rst_n), .rst_sync_n(rst_sync_n));

  pxt_skid #(.Width(64)) u_skid (
      .clk(clk), .rst_n(rst_sync_n), .in_valid(in_valid), .in_ready(rdy[0]), .in_data(in_data),
      .out_valid(vout[0]), .out_ready(out_ready), .out_data(d0));

  pxt_fifo #(.Width(64), .Depth(128)) u_fifo_ram (
      .clk(clk), .rst_n(rst_sync_n), .in_valid(in_valid), .in_ready(rdy[1]), .in_data(in_data),
      .out_valid(vout[1]), .out_ready(out_ready), .out_data(d1), .count(c0));

  pxt_fifo #(.Width(64), .Depth(1)) u_fifo_1 (
      .clk(clk), .rst_n(rst_sync_n), .in_valid(in_valid), .in_ready(rdy[2]), .in_data(in_data),
      .out_valid(vout[2]), .out_ready(out_ready), .out_data(d2), .count(c1[0]));
  assign c1[1] = 1'b0;

  pxt_fifo #(.Width(64), .Depth(5)) u_fifo_5 (
      .clk(clk), .rst_n(rst_sync_n), .in_valid(in_valid), .in_ready(rdy[3]), .in_data(in_data),
      .out_valid(vout[3]), .out_ready(out_ready), .out_data(d3), .count(c2));

  pxt_fifo #(.Width(40), .Depth(200)) u_fifo_ram2 (
      .clk(clk), .rst_n(rst_sync_n), .in_valid(in_valid), .in_ready(rdy[4]), .in_data(in_data[39:0]),
      .out_valid(vout[4]), .out_ready(out_ready), .out_data(d4[39:0]), .count(c3));
  assign d4[63:40] = '0;
  assign rdy[5]  = 1'b0;
  assign vout[5] = 1'b0;

  // Frame store geometry: one fakeram7_2048x39
  pxt_ram_sp #(.Depth(2048), .Width(32)) u_sp_fs (
      .clk(clk), .en(en), .we(we), .addr(addr), .wdata(in_data[31:0]), .rdata(d5[31:0]));
  assign d5[63:32] = '0;

  // Tiled in depth: two fakeram7_256x256
  pxt_ram_sp #(.Depth(512), .Width(64)) u_sp_deep (
      .clk(clk), .en(en), .we(we), .addr(addr[8:0]), .wdata(in_data), .rdata(d6));

  // Tiled in width and depth: 3x2 fakeram7_64x21
  pxt_ram_sp #(.Depth(150), .Width(40), .MacroDepth(64), .MacroWidth(21)) u_sp_tiled (
      .clk(clk), .en(en), .we(we), .addr(addr[7:0]), .wdata(in_data[39:0]), .rdata(d7[39:0]));
  assign d7[63:40] = '0;

  // Flops
  pxt_ram_sp #(.Depth(64), .Width(16)) u_sp_flops (
      .clk(clk), .en(en), .we(we), .addr(addr[5:0]), .wdata(in_data[15:0]), .rdata(d8[15:0]));
  assign d8[63:16] = '0;

  // 1R1W tiled in width and depth: 4x2 fakeregfile_32x46
  pxt_ram_1r1w #(.Depth(100), .Width(50), .MacroDepth(32), .MacroWidth(46)) u_rf_tiled (
      .clk(clk), .wr_en(we), .wr_addr(addr[6:0]), .wr_data(in_data[49:0]),
      .rd_en(en), .rd_addr(addr[10:4]), .rd_data(d9[49:0]));
  assign d9[63:50] = '0;

  assign sum = d0 ^ d1 ^ d2 ^ d3 ^ d4 ^ d5 ^ d6 ^ d7 ^ d8 ^ d9 ^
               {c0, c1, c2, c3, vout, rdy, 31'd0};

endmodule
