// Assignment engine

module pxt_assign
  import pxt_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            track_assign_job_valid,
    output logic            track_assign_job_ready,
    input  pxt_assign_job_t track_assign_job,
    input  logic            track_assign_cost_valid,
    output logic            track_assign_cost_ready,
    // Rows arrive in site order, so the site field is only checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_cost_row_t   track_assign_cost,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            assign_track_match_valid,
    input  logic            assign_track_match_ready,
    output pxt_match_t      assign_track_match
);

  localparam int unsigned RowW = MaxIons * CostW;
  localparam int unsigned DecW = 2 * MaxIons;

  typedef enum logic [2:0] {
    StIdle,
    StRows,
    StTraceRead,
    StTraceLoad,
    StTraceStep,
    StSolve,
    StEmit
  } pxt_assign_state_e;

  pxt_assign_state_e           state_q;
  logic                        running_q;

  pxt_assign_job_t             job_q;
  logic              [CostW:0] skip_pair_q;

  logic                        job_fire;
  logic                        cost_fire;
  logic                        match_fire;
  assign job_fire   = track_assign_job_valid && track_assign_job_ready;
  assign cost_fire  = track_assign_cost_valid && track_assign_cost_ready;
  assign match_fire = assign_track_match_valid && assign_track_match_ready;

  // Rows taken, rows read back, rows run
  logic       [IonCntW-1:0]              rows_in_q;
  logic       [IonCntW-1:0]              rows_read_q;
  logic       [IonCntW-1:0]              row_next_q;
  logic       [IonCntW-1:0]              row_cur_q;
  logic                                  cost_read;
  logic                                  dp_read;
  logic       [IonIdxW-1:0]              cost_read_addr;
  logic       [   RowW-1:0]              cost_write_row;
  logic                                  cost_pending_q;
  logic                                  cost_held_q;
  logic       [   RowW-1:0]              cost_ram_rdata;
  logic       [   RowW-1:0]              cost_held_row_q;

  logic                                  row_start;
  logic                                  row_busy;
  logic                                  row_done;
  logic       [MaxIons-1:0][        1:0] row_dec;

  // Decision RAM ports
  logic                                  dec_write;
  logic       [IonIdxW-1:0]              dec_write_addr;
  logic                                  dec_read;
  logic       [IonIdxW-1:0]              dec_read_addr;
  logic       [   DecW-1:0]              dec_ram_rdata;

  // Traceback
  logic       [IonCntW-1:0]              trace_site_q;
  logic       [IonCntW-1:0]              trace_ion_q;
  logic       [MaxIons-1:0][        1:0] trace_cur_q;
  logic       [MaxIons-1:0][        1:0] trace_ahead_q;
  logic                                  trace_fresh_q;
  logic       [MaxIons-1:0][        1:0] trace_ahead;
  logic       [        1:0]              trace_dec;
  logic                                  trace_end;

  logic       [MaxIons-1:0]              match_hit_q;
  logic       [MaxIons-1:0][IonIdxW-1:0] match_ion_q;

  // Kuhn-Munkres solver
  logic                                  km_start_q;
  logic                                  km_read;
  logic       [IonIdxW-1:0]              km_read_addr;
  logic                                  km_done;
  logic                                  km_matched;
  logic       [IonIdxW-1:0]              km_ion;

  // Emit
  logic       [IonCntW-1:0]              emit_idx_q;
  logic       [IonCntW-1:0]              emit_count;
  logic                                  emit_load;
  logic                                  out_valid_q;
  pxt_match_t                            out_beat_q;

  // Take no job while reset is asserted
  assign track_assign_job_ready = running_q && (state_q == StIdle);
  assign track_assign_cost_ready = (state_q == StRows || state_q == StSolve) &&
      (rows_in_q < job_q.sites);

  // Code 2D costs at or above SKIP_SITE + SKIP_ION as 0xFFFF, which the
  // solver reads as that sum
  always_comb begin
    for (int unsigned j = 0; j < MaxIons; j++) begin
      logic [CostW-1:0] cost;
      cost = track_assign_cost.cost[j];
      cost_write_row[j*CostW+:CostW] = (!job_q.linear && (CostW + 1)'(cost) >= skip_pair_q) ?
          CostForbidden : cost;
    end
  end

  // Store cost rows in arrival order
  pxt_ram_1r1w #(
      .Depth(MaxIons),
      .Width(RowW)
  ) u_cost_ram (
      .clk    (clk),
      .wr_en  (cost_fire),
      .wr_addr(rows_in_q[IonIdxW-1:0]),
      .wr_data(cost_write_row),
      .rd_en  (cost_read),
      .rd_addr(cost_read_addr),
      .rd_data(cost_ram_rdata)
  );

  // Read the next row once it is stored and the holding register is free
  assign dp_read = (state_q == StRows) && !cost_pending_q && !cost_held_q &&
      (rows_read_q < rows_in_q);
  assign cost_read = dp_read || km_read;
  assign cost_read_addr = (state_q == StSolve) ? km_read_addr : rows_read_q[IonIdxW-1:0];

  // Start a row when the engine is free and its costs are held
  assign row_start = (state_q == StRows) && !row_busy && (row_next_q <= job_q.sites) &&
      (row_next_q == '0 || cost_held_q);

  pxt_assign_row u_row (
      .clk           (clk),
      .rst_n         (rst_n),
      .row_start     (row_start),
      .row_first     (row_next_q == '0),
      .row_cost      (cost_held_row_q),
      .skip_site_cost(job_q.skip_site_cost),
      .skip_ion_cost (job_q.skip_ion_cost),
      .skip_pair_cost(skip_pair_q),
      .row_busy      (row_busy),
      .row_done      (row_done),
      .row_dec       (row_dec)
  );

  // Keep the decisions of row i at address i - 1
  assign dec_write      = row_done && (row_cur_q != '0);
  assign dec_write_addr = IonIdxW'(row_cur_q - 1'b1);

  pxt_ram_1r1w #(
      .Depth(MaxIons),
      .Width(DecW)
  ) u_dec_ram (
      .clk    (clk),
      .wr_en  (dec_write),
      .wr_addr(dec_write_addr),
      .wr_data(row_dec),
      .rd_en  (dec_read),
      .rd_addr(dec_read_addr),
      .rd_data(dec_ram_rdata)
  );

  pxt_assign_km u_km (
      .clk           (clk),
      .rst_n         (rst_n),
      .solve_start   (km_start_q),
      .sites         (job_q.sites),
      .ions          (job_q.ions),
      .skip_site_cost(job_q.skip_site_cost),
      .skip_ion_cost (job_q.skip_ion_cost),
      .skip_pair_cost(skip_pair_q),
      .rows_stored   (rows_in_q),
      .cost_read     (km_read),
      .cost_read_addr(km_read_addr),
      .cost_read_row (cost_ram_rdata),
      .solve_done    (km_done),
      .answer_site   (emit_idx_q[IonIdxW-1:0]),
      .answer_matched(km_matched),
      .answer_ion    (km_ion)
  );

  // Step back one cell a cycle
  assign trace_ahead = trace_fresh_q ? dec_ram_rdata : trace_ahead_q;
  assign trace_end   = (trace_site_q == '0) || (trace_ion_q == '0);

  always_comb begin
    trace_dec = '0;
    for (int unsigned j = 0; j < MaxIons; j++) begin
      if (trace_ion_q == IonCntW'(j + 1)) begin
        trace_dec = trace_cur_q[j];
      end
    end
  end

  always_comb begin
    dec_read      = 1'b0;
    dec_read_addr = '0;
    case (state_q)
      StTraceRead: begin
        dec_read      = 1'b1;
        dec_read_addr = IonIdxW'(trace_site_q - 1'b1);
      end
      StTraceLoad: begin
        dec_read      = (trace_site_q >= IonCntW'(2));
        dec_read_addr = IonIdxW'(trace_site_q - IonCntW'(2));
      end
      StTraceStep: begin
        dec_read      = !trace_end && !trace_dec[1] && (trace_site_q >= IonCntW'(3));
        dec_read_addr = IonIdxW'(trace_site_q - IonCntW'(3));
      end
      default: begin
        dec_read      = 1'b0;
        dec_read_addr = '0;
      end
    endcase
  end

  assign emit_count = (job_q.sites == '0) ? IonCntW'(1) : job_q.sites;
  assign emit_load = (state_q == StEmit) && (emit_idx_q < emit_count) &&
      (!out_valid_q || assign_track_match_ready);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= StIdle;
      running_q      <= 1'b0;
      job_q          <= '0;
      skip_pair_q    <= '0;
      km_start_q     <= 1'b0;
      rows_in_q      <= '0;
      rows_read_q    <= '0;
      row_next_q     <= '0;
      row_cur_q      <= '0;
      cost_pending_q <= 1'b0;
      cost_held_q    <= 1'b0;
      trace_site_q   <= '0;
      trace_ion_q    <= '0;
      trace_fresh_q  <= 1'b0;
      match_hit_q    <= '0;
      emit_idx_q     <= '0;
      out_valid_q    <= 1'b0;
    end else begin
      running_q      <= 1'b1;
      cost_pending_q <= dp_read;
      km_start_q     <= 1'b0;
      if (cost_fire) begin
        rows_in_q <= rows_in_q + 1'b1;
      end
      if (dp_read) begin
        rows_read_q <= rows_read_q + 1'b1;
      end
      if (cost_pending_q) begin
        cost_held_q <= 1'b1;
      end else if (row_start && row_next_q != '0) begin
        cost_held_q <= 1'b0;
      end
      if (row_start) begin
        row_next_q <= row_next_q + 1'b1;
        row_cur_q  <= row_next_q;
      end

      case (state_q)
        StIdle: begin
          if (job_fire) begin
            job_q <= track_assign_job;
            skip_pair_q <= (CostW + 1)'(track_assign_job.skip_site_cost) +
                (CostW + 1)'(track_assign_job.skip_ion_cost);
            rows_in_q <= '0;
            rows_read_q <= '0;
            row_next_q <= '0;
            row_cur_q <= '0;
            match_hit_q <= '0;
            emit_idx_q <= '0;
            if (track_assign_job.sites == '0) begin
              state_q <= StEmit;
            end else if (track_assign_job.linear) begin
              state_q <= StRows;
            end else begin
              km_start_q <= 1'b1;
              state_q    <= StSolve;
            end
          end
        end

        StRows: begin
          if (row_done && row_cur_q == job_q.sites) begin
            trace_site_q <= job_q.sites;
            trace_ion_q  <= job_q.ions;
            state_q      <= StTraceRead;
          end
        end

        StTraceRead: begin
          state_q <= StTraceLoad;
        end

        StTraceLoad: begin
          trace_fresh_q <= (trace_site_q >= IonCntW'(2));
          state_q       <= StTraceStep;
        end

        StTraceStep: begin
          if (trace_end) begin
            trace_fresh_q <= 1'b0;
            state_q       <= StEmit;
          end else if (trace_dec[1]) begin
            trace_ion_q   <= trace_ion_q - 1'b1;
            trace_fresh_q <= 1'b0;
          end else begin
            if (trace_dec[0]) begin
              match_hit_q[IonIdxW'(trace_site_q-1'b1)] <= 1'b1;
              trace_ion_q <= trace_ion_q - 1'b1;
            end
            trace_site_q  <= trace_site_q - 1'b1;
            trace_fresh_q <= (trace_site_q >= IonCntW'(3));
          end
        end

        StSolve: begin
          if (km_done && !km_start_q) begin
            state_q <= StEmit;
          end
        end

        StEmit: begin
          if (emit_load) begin
            emit_idx_q  <= emit_idx_q + 1'b1;
            out_valid_q <= 1'b1;
          end else if (match_fire) begin
            out_valid_q <= 1'b0;
          end
          if (match_fire && out_beat_q.last) begin
            state_q <= StIdle;
          end
        end

        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (cost_pending_q) begin
      cost_held_row_q <= cost_ram_rdata;
    end
    if (state_q == StTraceLoad) begin
      trace_cur_q <= dec_ram_rdata;
    end
    if (state_q == StTraceStep && !trace_end) begin
      if (trace_dec[1]) begin
        if (trace_fresh_q) begin
          trace_ahead_q <= dec_ram_rdata;
        end
      end else begin
        trace_cur_q <= trace_ahead;
      end
      if (trace_dec == 2'b01) begin
        match_ion_q[IonIdxW'(trace_site_q-1'b1)] <= IonIdxW'(trace_ion_q - 1'b1);
      end
    end
    if (emit_load) begin
      out_beat_q.site <= IonIdxW'(emit_idx_q);
      if (job_q.linear || job_q.sites == '0) begin
        out_beat_q.matched <= match_hit_q[IonIdxW'(emit_idx_q)];
        out_beat_q.ion <= match_hit_q[IonIdxW'(emit_idx_q)] ? match_ion_q[IonIdxW'(emit_idx_q)] : '0;
      end else begin
        out_beat_q.matched <= km_matched;
        out_beat_q.ion     <= km_ion;
      end
      out_beat_q.last <= (emit_idx_q == emit_count - 1'b1);
    end
  end

  assign assign_track_match_valid = out_valid_q;
  assign assign_track_match       = out_beat_q;

endmodule
