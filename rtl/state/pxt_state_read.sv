// State aperture reads and sums

module pxt_state_read
  import pxt_pkg::*;
  import pxt_state_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          frame_start,
    // The frame number is not needed for reading
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_state_frame_t              frame,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          read_busy,
    output logic                          track_rd_en,
    output logic             [TrackW-1:0] track_rd_addr,
    input  pxt_state_track_t              track_rd_data,
    output logic                          state_store_req_valid,
    input  logic                          state_store_req_ready,
    output pxt_seg_req_t                  state_store_req,
    input  logic                          store_state_resp_valid,
    // An aborted bank returns invalid lanes, which sum to zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_seg_resp_t                 store_state_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          sum_wr_en,
    output logic             [TrackW-1:0] sum_wr_addr,
    output pxt_state_sum_t                sum_wr_data
);

  localparam int unsigned TagCntW = $clog2(TagDepth + 1);
  localparam int unsigned LaneSumW = PixW + 2;
  localparam logic signed [SumW-1:0] CountMax = SumW'((1 << (StateCountW - 1)) - 1);
  localparam logic signed [SumW-1:0] CountMin = -SumW'(1 << (StateCountW - 1));

  // Track walk
  logic            [    IonCntW-1:0]           next_track_q;
  logic                                        walk_q;
  logic                                        walk_issue;
  logic            [   DescCntW-1:0]           desc_count;
  logic            [            2:0]           geom_valid_q;

  // Geometry pipeline
  logic            [     TrackW-1:0]           track_g1;
  logic            [     TrackW-1:0]           track_g2;
  logic            [     TrackW-1:0]           track_g3;
  logic                                        disc_g2;
  logic                                        disc_g3;
  logic            [      HalfW-1:0]           half_g2;
  logic            [      HalfW-1:0]           half_g3;
  logic signed     [      SpanW-1:0]           centre_x_g2;
  logic signed     [      SpanW-1:0]           centre_y_g2;
  logic signed     [      SpanW-1:0]           left_g3;
  logic signed     [      SpanW-1:0]           right_g3;
  logic signed     [      SpanW-1:0]           top_g3;
  logic signed     [      SpanW-1:0]           bottom_g3;
  pxt_state_desc_t                             desc_g3;
  logic                                        desc_push;
  // The walk never overfills the queue, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        desc_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor queue and requests
  logic                                        desc_valid;
  logic                                        desc_pop;
  pxt_state_desc_t                             desc;
  logic            [    HeightW-1:0]           row_q;
  logic                                        row_first_q;
  logic                                        req_load;
  logic                                        req_valid_q;
  pxt_seg_req_t                                req_q;
  logic                                        tag_ready;
  // Responses only come for loaded tags, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  pxt_state_tag_t                              tag_load;
  pxt_state_tag_t                              tag_head;
  logic            [    TagCntW-1:0]           tag_count;

  // Response sums
  logic                                        valid_p1;
  logic                                        valid_p2;
  logic                                        valid_p3;
  logic                                        valid_p4;
  pxt_state_tag_t                              tag_p1;
  pxt_state_tag_t                              tag_p2;
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_state_tag_t                              tag_p3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [MaxAperture-1:0][PixW-1:0] pix_p1;
  logic                                        saturated_p1;
  logic                                        saturated_p2;
  logic                                        saturated_p3;
  logic signed     [   LaneSumW-1:0]           part_p2         [3];
  logic signed     [    RowSumW-1:0]           row_sum_p3;
  logic signed     [       SumW-1:0]           total_q;
  logic                                        saturated_q;
  logic            [     TrackW-1:0]           total_track_q;
  logic                                        total_clipped_q;

  // Walk the tracks of the frame in order while the descriptor queue has room
  assign walk_issue = walk_q &&
      (32'(desc_count) + 32'(geom_valid_q[0]) + 32'(geom_valid_q[1]) + 32'(geom_valid_q[2]) <
       DescDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q       <= 1'b0;
      next_track_q <= '0;
    end else if (frame_start) begin
      walk_q       <= frame.tracks != '0;
      next_track_q <= '0;
    end else if (walk_issue) begin
      walk_q       <= next_track_q + IonCntW'(1) < frame.tracks;
      next_track_q <= next_track_q + IonCntW'(1);
    end
  end

  assign track_rd_en   = walk_issue;
  assign track_rd_addr = next_track_q[TrackW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geom_valid_q <= '0;
    end else begin
      geom_valid_q <= {geom_valid_q[1:0], walk_issue};
    end
  end

  always_ff @(posedge clk) begin
    if (walk_issue) begin
      track_g1 <= next_track_q[TrackW-1:0];
    end
  end

  // Shift the centre by the move of the window and look up the aperture
  always_ff @(posedge clk) begin
    if (geom_valid_q[0]) begin
      track_g2    <= track_g1;
      disc_g2     <= frame.live.enable[track_rd_data.key.species];
      half_g2     <= HalfW'(frame.live.aperture[track_rd_data.key.species] >> 1);
      centre_x_g2 <= SpanW'(track_rd_data.cx) - SpanW'(frame.shift_x);
      centre_y_g2 <= SpanW'(track_rd_data.cy) - SpanW'(frame.shift_y);
    end
  end

  // Aperture edges
  always_ff @(posedge clk) begin
    if (geom_valid_q[1]) begin
      track_g3  <= track_g2;
      disc_g3   <= disc_g2;
      half_g3   <= half_g2;
      left_g3   <= centre_x_g2 - SpanW'($signed({1'b0, half_g2}));
      right_g3  <= centre_x_g2 + SpanW'($signed({1'b0, half_g2}));
      top_g3    <= centre_y_g2 - SpanW'($signed({1'b0, half_g2}));
      bottom_g3 <= centre_y_g2 + SpanW'($signed({1'b0, half_g2}));
    end
  end

  // Clip the aperture to the window
  logic signed [SpanW-1:0] width_g3;
  logic signed [SpanW-1:0] height_g3;
  logic                    hit_x_g3;
  logic                    hit_y_g3;

  always_comb begin
    width_g3          = $signed({{(SpanW - WidthW) {1'b0}}, frame.width});
    height_g3         = $signed({{(SpanW - HeightW) {1'b0}}, frame.height});
    hit_x_g3          = right_g3 >= 0 && left_g3 < width_g3;
    hit_y_g3          = bottom_g3 >= 0 && top_g3 < height_g3;

    desc_g3           = '0;
    desc_g3.track     = track_g3;
    desc_g3.half      = half_g3;
    desc_g3.clipped   = left_g3 < 0 || right_g3 >= width_g3 || top_g3 < 0 || bottom_g3 >= height_g3;
    desc_g3.empty     = !(hit_x_g3 && hit_y_g3);
    desc_g3.x         = ReadXW'(left_g3) & ~ReadXW'(1);
    desc_g3.lane      = left_g3[0];
    desc_g3.row_first = (top_g3 < 0) ? '0 : HeightW'(top_g3);
    desc_g3.row_last  = (bottom_g3 >= height_g3) ? frame.height - HeightW'(1) : HeightW'(bottom_g3);
    if (desc_g3.empty) begin
      desc_g3.x         = '0;
      desc_g3.lane      = 1'b0;
      desc_g3.row_first = '0;
      desc_g3.row_last  = '0;
    end
  end

  // Tracks of species left out make no requests
  assign desc_push = geom_valid_q[2] && disc_g3;

  pxt_fifo #(
      .Width($bits(pxt_state_desc_t)),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_room),
      .in_data  (desc_g3),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc),
      .count    (desc_count)
  );

  // Load one request a row, held stable until the frame store takes it
  assign req_load = desc_valid && tag_ready && (!req_valid_q || state_store_req_ready);
  assign desc_pop = req_load && (desc.empty || (desc.row_first + row_q == desc.row_last));

  always_comb begin
    tag_load         = '0;
    tag_load.track   = desc.track;
    tag_load.lane    = desc.lane;
    tag_load.half    = desc.half;
    tag_load.first   = row_first_q;
    tag_load.last    = desc_pop;
    tag_load.clipped = desc.clipped;
    tag_load.empty   = desc.empty;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q       <= '0;
      row_first_q <= 1'b1;
    end else if (desc_pop) begin
      row_q       <= '0;
      row_first_q <= 1'b1;
    end else if (req_load) begin
      row_q       <= row_q + HeightW'(1);
      row_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (state_store_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  // An aperture without a row in the window asks for row -1, which reads no RAM
  always_ff @(posedge clk) begin
    if (req_load) begin
      req_q.bank <= frame.bank;
      req_q.x    <= desc.x;
      if (desc.empty) begin
        req_q.row <= '1;
      end else begin
        req_q.row <= ReadYW'(desc.row_first + row_q);
      end
    end
  end

  assign state_store_req_valid = req_valid_q;
  assign state_store_req       = req_q;

  // Tags of requests loaded and not yet answered, in order
  pxt_fifo #(
      .Width($bits(pxt_state_tag_t)),
      .Depth(TagDepth)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_load),
      .in_ready (tag_ready),
      .in_data  (tag_load),
      .out_valid(tag_valid),
      .out_ready(store_state_resp_valid),
      .out_data (tag_head),
      .count    (tag_count)
  );

  // Take the aperture lanes of the row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
    end else begin
      valid_p1 <= store_state_resp_valid;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3 && tag_p3.last;
    end
  end

  logic [MaxAperture-1:0][PixW-1:0] pix_p0;
  logic [MaxAperture-1:0]           used_p0;
  logic                             saturated_p0;

  always_comb begin
    saturated_p0 = 1'b0;
    for (int unsigned lane = 0; lane < MaxAperture; lane++) begin
      used_p0[lane] = !tag_head.empty && (lane <= 2 * 32'(tag_head.half)) &&
          store_state_resp.pix_valid[lane+32'(tag_head.lane)];
      pix_p0[lane] = used_p0[lane] ? store_state_resp.pix[lane+32'(tag_head.lane)] : '0;
      if (used_p0[lane] && (pix_p0[lane] == PixSatHigh || pix_p0[lane] == PixSatLow)) begin
        saturated_p0 = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_state_resp_valid) begin
      tag_p1       <= tag_head;
      pix_p1       <= pix_p0;
      saturated_p1 <= saturated_p0;
    end
  end

  // Sum the lanes in threes
  always_ff @(posedge clk) begin
    if (valid_p1) begin
      tag_p2       <= tag_p1;
      saturated_p2 <= saturated_p1;
      for (int unsigned part = 0; part < 3; part++) begin
        part_p2[part] <= LaneSumW'($signed(pix_p1[3*part])) + LaneSumW'($signed(pix_p1[3*part+1])) +
            LaneSumW'($signed(pix_p1[3*part+2]));
      end
    end
  end

  // Row sum
  always_ff @(posedge clk) begin
    if (valid_p2) begin
      tag_p3       <= tag_p2;
      saturated_p3 <= saturated_p2;
      row_sum_p3   <= RowSumW'(part_p2[0]) + RowSumW'(part_p2[1]) + RowSumW'(part_p2[2]);
    end
  end

  // Add the row to the track's total
  always_ff @(posedge clk) begin
    if (valid_p3) begin
      if (tag_p3.first) begin
        total_q     <= SumW'(row_sum_p3);
        saturated_q <= saturated_p3;
      end else begin
        total_q     <= total_q + SumW'(row_sum_p3);
        saturated_q <= saturated_q || saturated_p3;
      end
      total_track_q   <= tag_p3.track;
      total_clipped_q <= tag_p3.clipped;
    end
  end

  // Write the saturated count at the track's last row
  always_comb begin
    sum_wr_en             = valid_p4;
    sum_wr_addr           = total_track_q;
    sum_wr_data.clipped   = total_clipped_q;
    sum_wr_data.saturated = saturated_q;
    if (total_q > CountMax) begin
      sum_wr_data.count = CountMax[StateCountW-1:0];
    end else if (total_q < CountMin) begin
      sum_wr_data.count = CountMin[StateCountW-1:0];
    end else begin
      sum_wr_data.count = total_q[StateCountW-1:0];
    end
  end

  // Busy until every track's sum is written
  assign read_busy = walk_q || (geom_valid_q != '0) || desc_valid || req_valid_q ||
      (tag_count != '0) || valid_p1 || valid_p2 || valid_p3 || valid_p4;

endmodule
