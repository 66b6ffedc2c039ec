// Cost row generator

module pxt_track_cost
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      cost_start,
    input  logic             [IonCntW-1:0]            cost_sites,
    input  logic             [IonCntW-1:0]            cost_ions,
    input  pxt_track_pos_t   [MaxIons-1:0]            cost_track_pos,
    input  pxt_track_state_t [MaxIons-1:0]            cost_track_state,
    input  pxt_track_ion_t   [MaxIons-1:0]            cost_ion,
    input  logic             [MaxIons-1:0][CostW-1:0] cost_gate,
    input  logic                                      cost_rotating,
    input  pxt_track_pos_t   [MaxIons-1:0]            cost_lab_pred,
    output logic                                      track_assign_cost_valid,
    input  logic                                      track_assign_cost_ready,
    output pxt_cost_row_t                             track_assign_cost
);

  localparam int unsigned Groups = MaxIons / NumLanes;
  localparam int unsigned DistLatency = 4;

  typedef struct packed {
    logic               valid;
    logic               last;
    logic [GroupW-1:0]  group;
    logic [IonIdxW-1:0] site;
  } pxt_track_cost_tag_t;

  logic                                             issuing_q;
  logic                [    IonCntW-1:0]            issue_site_q;
  logic                [     GroupW-1:0]            issue_group_q;
  logic                [     GroupW-1:0]            last_group_q;
  logic                [    IonCntW-1:0]            rows_issued_q;
  logic                [    IonCntW-1:0]            rows_taken_q;
  logic                [    IonCntW-1:0]            sites_q;
  logic                [    IonCntW-1:0]            ions_q;
  logic                                             issue;
  logic                                             row_fire;

  pxt_track_cost_tag_t                              tag_a;
  pxt_track_cost_tag_t                              tag_a_q;
  pxt_track_cost_tag_t                              tag_b_q;
  pxt_track_cost_tag_t [DistLatency-1:0]            tag_delay_q;
  pxt_track_cost_tag_t                              tag_out;

  pxt_track_pos_t                                   pos_a_q;
  logic signed         [       VelW-1:0]            vel_x_a_q;
  logic signed         [       VelW-1:0]            vel_y_a_q;
  logic                [      CostW-1:0]            gate_a_q;

  logic signed         [  TrackPosW-1:0]            pred_x_b_q;
  logic signed         [  TrackPosW-1:0]            pred_y_b_q;
  logic                [      CostW-1:0]            gate_b_q;
  logic                [   NumLanes-1:0][ PosW-1:0] meas_x_b_q;
  logic                [   NumLanes-1:0][ PosW-1:0] meas_y_b_q;

  // The tag line carries the lane timing, so the lanes' own valid is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [   NumLanes-1:0]            lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [   NumLanes-1:0][CostW-1:0] lane_cost;

  logic                [    MaxIons-1:0][CostW-1:0] build_q;
  logic                [    MaxIons-1:0][CostW-1:0] build_next;
  logic                                             build_full_q;
  logic                [    IonIdxW-1:0]            build_site_q;
  logic                                             out_valid_q;
  pxt_cost_row_t                                    out_row_q;
  logic                                             out_free;
  logic                                             out_load;

  assign row_fire = track_assign_cost_valid && track_assign_cost_ready;

  // Issue a row while at most one other row is outstanding
  assign issue = issuing_q || (rows_issued_q < sites_q &&
      (rows_issued_q - rows_taken_q) < IonCntW'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q     <= 1'b0;
      issue_site_q  <= '0;
      issue_group_q <= '0;
      last_group_q  <= '0;
      rows_issued_q <= '0;
      rows_taken_q  <= '0;
      sites_q       <= '0;
      ions_q        <= '0;
    end else if (cost_start) begin
      issuing_q     <= 1'b0;
      issue_site_q  <= '0;
      issue_group_q <= '0;
      last_group_q  <= (cost_ions == '0) ? '0 : GroupW'((cost_ions - 1'b1) >> LaneW);
      rows_issued_q <= '0;
      rows_taken_q  <= '0;
      sites_q       <= cost_sites;
      ions_q        <= cost_ions;
    end else begin
      if (row_fire) begin
        rows_taken_q <= rows_taken_q + 1'b1;
      end
      if (issue) begin
        if (!issuing_q) begin
          rows_issued_q <= rows_issued_q + 1'b1;
        end
        if (issue_group_q == last_group_q) begin
          issuing_q     <= 1'b0;
          issue_group_q <= '0;
          issue_site_q  <= issue_site_q + 1'b1;
        end else begin
          issuing_q     <= 1'b1;
          issue_group_q <= issue_group_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    tag_a       = '0;
    tag_a.valid = issue && !cost_start;
    tag_a.last  = (issue_group_q == last_group_q);
    tag_a.group = issue_group_q;
    tag_a.site  = IonIdxW'(issue_site_q);
  end

  // Fetch the track of the row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_a_q     <= '0;
      tag_b_q     <= '0;
      tag_delay_q <= '0;
    end else begin
      tag_a_q     <= tag_a;
      tag_b_q     <= tag_a_q;
      tag_delay_q <= {tag_delay_q[DistLatency-2:0], tag_b_q};
    end
  end

  // Take the lab prediction with no velocity in rotating mode, which the
  // predict stage then passes through unchanged
  always_ff @(posedge clk) begin
    if (tag_a.valid) begin
      if (cost_rotating) begin
        pos_a_q   <= cost_lab_pred[tag_a.site];
        vel_x_a_q <= '0;
        vel_y_a_q <= '0;
      end else begin
        pos_a_q   <= cost_track_pos[tag_a.site];
        vel_x_a_q <= cost_track_state[tag_a.site].vel_x;
        vel_y_a_q <= cost_track_state[tag_a.site].vel_y;
      end
      gate_a_q <= cost_gate[tag_a.site];
    end
  end

  // Predict and pick the lane ions of the group
  always_ff @(posedge clk) begin
    if (tag_a_q.valid) begin
      pred_x_b_q <= predict(pos_a_q.x, vel_x_a_q);
      pred_y_b_q <= predict(pos_a_q.y, vel_y_a_q);
      gate_b_q   <= gate_a_q;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        meas_x_b_q[lane] <= cost_ion[{tag_a_q.group, LaneW'(lane)}].x;
        meas_y_b_q[lane] <= cost_ion[{tag_a_q.group, LaneW'(lane)}].y;
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    pxt_track_dist u_dist (
        .clk            (clk),
        .rst_n          (rst_n),
        .dist_valid     (tag_b_q.valid),
        .dist_pred_x    (pred_x_b_q),
        .dist_pred_y    (pred_y_b_q),
        .dist_meas_x    (meas_x_b_q[lane]),
        .dist_meas_y    (meas_y_b_q[lane]),
        .dist_gate      (gate_b_q),
        .dist_cost_valid(lane_valid[lane]),
        .dist_cost      (lane_cost[lane])
    );
  end

  assign tag_out = tag_delay_q[DistLatency-1];

  // Gather the groups of a row
  always_comb begin
    build_next = build_q;
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (tag_out.valid && tag_out.group == GroupW'(g)) begin
          build_next[g*NumLanes+lane] = lane_cost[lane];
        end
      end
    end
  end

  assign out_free = !out_valid_q || track_assign_cost_ready;
  assign out_load = out_free && (build_full_q || (tag_out.valid && tag_out.last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_full_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else if (cost_start) begin
      build_full_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      if (out_load) begin
        build_full_q <= 1'b0;
      end else if (tag_out.valid && tag_out.last) begin
        build_full_q <= 1'b1;
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (row_fire) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Hand over whole rows, entries past the ions forbidden
  always_ff @(posedge clk) begin
    if (tag_out.valid) begin
      build_q      <= build_next;
      build_site_q <= tag_out.site;
    end
    if (out_load) begin
      out_row_q.site <= build_full_q ? build_site_q : tag_out.site;
      for (int unsigned j = 0; j < MaxIons; j++) begin
        out_row_q.cost[j] <= (IonCntW'(j) < ions_q) ? build_next[j] : CostForbidden;
      end
    end
  end

  assign track_assign_cost_valid = out_valid_q;
  assign track_assign_cost       = out_row_q;

endmodule
