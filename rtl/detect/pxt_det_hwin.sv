// Detector horizontal window with edge replication

module pxt_det_hwin
  import pxt_pkg::*;
  import pxt_det_pkg::*;
#(
    parameter int unsigned Pairs = 5,
    parameter int unsigned DataW = 16,
    parameter int unsigned PassW = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  ctrl_all_clear,
    input  logic         [ WidthW-1:0]            ctrl_win_width,
    input  logic                                  in_valid,
    input  pxt_det_tag_t                          in_tag,
    input  logic         [        1:0][DataW-1:0] in_data,
    input  logic         [        1:0][PassW-1:0] in_pass,
    output logic                                  out_valid,
    output pxt_det_tag_t                          out_tag,
    output logic         [2*Pairs-1:0][DataW-1:0] out_taps,
    output logic         [        1:0][PassW-1:0] out_pass
);

  localparam int unsigned Elems = 2 * Pairs;
  localparam int unsigned Centre = (Pairs - 1) / 2;
  localparam int unsigned IdxW = $clog2(Elems);
  localparam int unsigned EdgeW = WidthW + 2;

  logic         [  Pairs-1:0]                       win_valid_q;
  pxt_det_tag_t [  Pairs-1:0]                       win_tag_q;
  logic         [  Pairs-1:0][      1:0][DataW-1:0] win_data_q;
  logic         [  Pairs-1:0][      1:0][PassW-1:0] win_pass_q;
  logic         [  Pairs-1:0][ IdxW-1:0]            win_lo_q;
  logic         [  Pairs-1:0][ IdxW-1:0]            win_hi_q;
  logic                                             shift_q;

  logic signed  [  EdgeW-1:0]                       first_idx;
  logic signed  [  EdgeW-1:0]                       last_idx;
  logic         [   IdxW-1:0]                       in_lo;
  logic         [   IdxW-1:0]                       in_hi;
  logic         [2**IdxW-1:0][DataW-1:0]            elems;
  logic         [   IdxW-1:0]                       centre_lo;
  logic         [   IdxW-1:0]                       centre_hi;

  // Window positions of the row's first and last pixel, seen from this pair
  assign first_idx = EdgeW'(2 * Centre) - EdgeW'({in_tag.m, 1'b0});
  assign last_idx = EdgeW'(ctrl_win_width) - EdgeW'(1) - EdgeW'({in_tag.m, 1'b0}) +
      EdgeW'(2 * Centre);
  assign in_lo = (first_idx < 0) ? '0 : IdxW'(first_idx);
  assign in_hi = (last_idx > EdgeW'(Elems - 1)) ? IdxW'(Elems - 1) : IdxW'(last_idx);

  // Shift one pair in for every pair that arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= '0;
      shift_q     <= 1'b0;
    end else if (ctrl_all_clear) begin
      win_valid_q <= '0;
      shift_q     <= 1'b0;
    end else begin
      shift_q <= in_valid;
      if (in_valid) begin
        win_valid_q <= {in_valid, win_valid_q[Pairs-1:1]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      win_tag_q  <= {in_tag, win_tag_q[Pairs-1:1]};
      win_data_q <= {in_data, win_data_q[Pairs-1:1]};
      win_pass_q <= {in_pass, win_pass_q[Pairs-1:1]};
      win_lo_q   <= {in_lo, win_lo_q[Pairs-1:1]};
      win_hi_q   <= {in_hi, win_hi_q[Pairs-1:1]};
    end
  end

  // Replicate the edge pixels into taps that fall outside the row
  // Pad to a power of two so that every index reads a defined value
  assign elems     = {{(2 ** IdxW - Elems) * DataW{1'b0}}, win_data_q};
  assign centre_lo = win_lo_q[Centre];
  assign centre_hi = win_hi_q[Centre];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (ctrl_all_clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= shift_q && win_valid_q[Centre];
    end
  end

  always_ff @(posedge clk) begin
    if (shift_q) begin
      out_tag  <= win_tag_q[Centre];
      out_pass <= win_pass_q[Centre];
      for (int idx = 0; idx < Elems; idx++) begin
        if (IdxW'(idx) < centre_lo) begin
          out_taps[idx] <= elems[centre_lo];
        end else if (IdxW'(idx) > centre_hi) begin
          out_taps[idx] <= elems[centre_hi];
        end else begin
          out_taps[idx] <= elems[idx];
        end
      end
    end
  end

endmodule
