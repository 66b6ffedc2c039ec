// Detector vertical Gaussian

module pxt_det_vgauss
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              ctrl_all_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each stage reads only its own fields of the frame parameters
    input  pxt_det_params_t                   ctrl_gauss_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              hgauss_vgauss_valid,
    input  pxt_det_tag_t                      hgauss_vgauss_tag,
    input  logic            [1:0][HorizW-1:0] hgauss_vgauss_horiz,
    input  logic            [1:0][  PixW-1:0] hgauss_vgauss_bg,
    output logic                              vgauss_nms_valid,
    output pxt_det_tag_t                      vgauss_nms_tag,
    output logic            [1:0][ PeakW-1:0] vgauss_nms_peak,
    output logic            [1:0][  PixW-1:0] vgauss_nms_bg
);

  localparam int unsigned AddrW = $clog2(MaxPairs);
  localparam int unsigned Stages = 6;
  localparam int unsigned Taps = 7;
  localparam int unsigned PreW = HorizW + 1;
  localparam int unsigned MulW = PreW + TapW + 1;
  localparam int unsigned AccW = MulW + 2;
  localparam int unsigned SumRowW = RowTagW + 1;

  typedef struct packed {
    logic [1:0][HorizW-1:0] horiz;
    logic [1:0][PixW-1:0]   bg;
  } line_t;

  logic         [   Stages-1:0]                         valid_q;
  pxt_det_tag_t [   Stages-1:0]                         tag_q;

  logic         [   HSlots-1:0]                         ram_wr_en;
  line_t        [   HSlots-1:0]                         ram_rd_data;
  line_t                                                line_in;
  logic                                                 rd_en;

  logic         [   HSlotW-1:0]                         slot_last_q;
  logic         [   HSlots-1:0][HSlotW-1:0]             sel;
  logic                                                 sel_stream;
  logic signed  [  SumRowW-1:0]                         last_row;

  logic         [   HSlots-1:0][HSlotW-1:0]             sel_s1;
  logic                                                 stream_s1;
  line_t                                                line_s1;
  logic         [   HSlots-1:0][HSlotW-1:0]             sel_s2;
  logic                                                 stream_s2;
  logic         [          1:0][HorizW-1:0]             horiz_s2;
  line_t        [2**HSlotW-1:0]                         rows_s2;
  logic         [     Taps-1:0][       1:0][HorizW-1:0] taps_s3;
  logic         [          1:0][  PixW-1:0]             bg_s3;
  logic         [          1:0][       3:0][  PreW-1:0] pre_s4;
  logic         [          1:0][       3:0][  MulW-1:0] prod_s5;
  logic         [          1:0][       1:0][  AccW-1:0] half_s6;
  logic         [          1:0][  AccW-1:0]             total;
  logic         [          1:0][ PeakW-1:0]             peak_s7;
  logic         [          1:0][  PixW-1:0]             bg_s4;
  logic         [          1:0][  PixW-1:0]             bg_s5;
  logic         [          1:0][  PixW-1:0]             bg_s6;
  logic         [          1:0][  PixW-1:0]             bg_s7;
  logic                                                 valid_s7;
  pxt_det_tag_t                                         tag_s7;

  assign last_row = SumRowW'(ctrl_gauss_params.height) - SumRowW'(1);
  assign line_in = '{horiz: hgauss_vgauss_horiz, bg: hgauss_vgauss_bg};
  assign rd_en = hgauss_vgauss_valid;

  // Remember which slot holds the bottom row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_last_q <= '0;
    end else if (hgauss_vgauss_valid && (hgauss_vgauss_tag.kind == PassMain) &&
                 (SumRowW'(hgauss_vgauss_tag.y) == last_row)) begin
      slot_last_q <= hgauss_vgauss_tag.slot;
    end
  end

  // Slot of each tap row y-6..y-1 after clamping to the window
  always_comb begin
    for (int tap = 0; tap < HSlots; tap++) begin
      logic signed [SumRowW-1:0] row;
      logic        [   HSlotW:0] wrapped;
      row = SumRowW'(hgauss_vgauss_tag.y) - SumRowW'(HSlots - tap);
      wrapped = (HSlotW + 1)'(hgauss_vgauss_tag.slot) + (HSlotW + 1)'(tap);
      if (row < 0) begin
        sel[tap] = '0;
      end else if (row > last_row) begin
        sel[tap] = slot_last_q;
      end else if (wrapped >= (HSlotW + 1)'(HSlots)) begin
        sel[tap] = HSlotW'(wrapped - (HSlotW + 1)'(HSlots));
      end else begin
        sel[tap] = HSlotW'(wrapped);
      end
    end
    sel_stream = hgauss_vgauss_tag.kind == PassMain;
  end

  // Valid and tag through the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      valid_s7 <= 1'b0;
    end else if (ctrl_all_clear) begin
      valid_q  <= '0;
      valid_s7 <= 1'b0;
    end else begin
      valid_q  <= {valid_q[Stages-2:0], hgauss_vgauss_valid};
      valid_s7 <= valid_q[Stages-1];
    end
  end

  always_ff @(posedge clk) begin
    if (hgauss_vgauss_valid) begin
      tag_q[0] <= hgauss_vgauss_tag;
    end
    for (int stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
    if (valid_q[Stages-1]) begin
      tag_s7 <= tag_q[Stages-1];
    end
  end

  // Stage 1: line buffer read in flight
  always_ff @(posedge clk) begin
    if (hgauss_vgauss_valid) begin
      sel_s1    <= sel;
      stream_s1 <= sel_stream;
      line_s1   <= line_in;
    end
  end

  // Write this row after its slot has been read
  always_comb begin
    for (int slot = 0; slot < HSlots; slot++) begin
      ram_wr_en[slot] = valid_q[0] && (tag_q[0].kind == PassMain) &&
          (tag_q[0].slot == HSlotW'(slot));
    end
  end

  for (genvar slot = 0; slot < HSlots; slot++) begin : g_line
    pxt_ram_1r1w #(
        .Depth(MaxPairs),
        .Width($bits(line_t))
    ) u_line_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en[slot]),
        .wr_addr(AddrW'(tag_q[0].m)),
        .wr_data(line_s1),
        .rd_en  (rd_en),
        .rd_addr(AddrW'(hgauss_vgauss_tag.m)),
        .rd_data(ram_rd_data[slot])
    );
  end

  // Stage 2: register the line buffer outputs
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      sel_s2    <= sel_s1;
      stream_s2 <= stream_s1;
      horiz_s2  <= line_s1.horiz;
      rows_s2   <= {{(2 ** HSlotW - HSlots) * $bits(line_t) {1'b0}}, ram_rd_data};
    end
  end

  // Stage 3: pick the seven rows
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int tap = 0; tap < HSlots; tap++) begin
        taps_s3[tap] <= rows_s2[sel_s2[tap]].horiz;
      end
      taps_s3[Taps-1] <= stream_s2 ? horiz_s2 : rows_s2[slot_last_q].horiz;
      bg_s3 <= rows_s2[sel_s2[3]].bg;
    end
  end

  // Stage 4: fold the symmetric taps
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      bg_s4 <= bg_s3;
      for (int lane = 0; lane < 2; lane++) begin
        pre_s4[lane][0] <= PreW'($signed(taps_s3[3][lane]));
        for (int offset = 1; offset < 4; offset++) begin
          pre_s4[lane][offset] <= PreW'($signed(taps_s3[3-offset][lane])) +
              PreW'($signed(taps_s3[3+offset][lane]));
        end
      end
    end
  end

  // Stage 5: tap products
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      bg_s5 <= bg_s4;
      for (int lane = 0; lane < 2; lane++) begin
        for (int offset = 0; offset < 4; offset++) begin
          prod_s5[lane][offset] <=
              MulW'($signed(pre_s4[lane][offset]) * $signed({1'b0, ctrl_gauss_params.tap[offset]}));
        end
      end
    end
  end

  // Stage 6: first adder level
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      bg_s6 <= bg_s5;
      for (int lane = 0; lane < 2; lane++) begin
        half_s6[lane][0] <= AccW'($signed(prod_s5[lane][0])) + AccW'($signed(prod_s5[lane][1]));
        half_s6[lane][1] <= AccW'($signed(prod_s5[lane][2])) + AccW'($signed(prod_s5[lane][3]));
      end
    end
  end

  // Stage 7: round and scale
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      total[lane] = half_s6[lane][0] + half_s6[lane][1] + AccW'(128);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      bg_s7 <= bg_s6;
      for (int lane = 0; lane < 2; lane++) begin
        peak_s7[lane] <= PeakW'($signed(total[lane][AccW-1:8]));
      end
    end
  end

  assign vgauss_nms_valid = valid_s7;
  assign vgauss_nms_tag   = tag_s7;
  assign vgauss_nms_peak  = peak_s7;
  assign vgauss_nms_bg    = bg_s7;

endmodule
