// Calibration map fetch

module pxt_cal_fetch
  import pxt_pkg::*;
  import pxt_ingest_pkg::*;
  import pxt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [ AxiLenW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic [         3:0] m_axi_arqos,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    // Every read uses ID 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxiIdW-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

    // Only the window of the active set and the map enable are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_cfg_t                   regs_cal_cfg,
    input pxt_live_t                  regs_cal_live,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       regs_cal_commit_pending,
    input logic                       ingest_regs_capture,
    input logic      [  AxiAddrW-1:0] regs_cal_offset_base,
    input logic      [  AxiAddrW-1:0] regs_cal_gain_base,
    input logic      [   StrideW-1:0] regs_cal_stride,
    input logic      [  AxiAddrW-1:0] regs_cal_bad_base,
    input logic      [ListCountW-1:0] regs_cal_bad_count,

    output logic         cal_ingest_valid,
    output pxt_cal_pix_t cal_ingest_pix,
    input  logic         ingest_cal_take,
    input  logic         ingest_cal_abort
);

  localparam int unsigned DescPtrW = $clog2(MaxOutstanding);
  localparam int unsigned DescCountW = $clog2(MaxOutstanding + 1);
  localparam int unsigned OutCountW = $clog2(MaxOutstanding + 1);
  localparam int unsigned RamAddrW = $clog2(2 * RamWords);
  localparam int unsigned RamIdxW = $clog2(RamWords);
  localparam int unsigned BlockBeats = 16;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [2:0] SizeBeat = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  typedef enum logic [1:0] {
    HalfFree = 2'd0,
    HalfFill = 2'd1,
    HalfFull = 2'd2
  } half_state_e;

  typedef enum logic [1:0] {
    KindOffset = 2'd0,
    KindGain   = 2'd1,
    KindList   = 2'd2
  } kind_e;

  // One outstanding burst
  typedef struct packed {
    kind_e               kind;
    logic                half;
    logic [WordIdxW-1:0] word;
  } desc_t;

  logic                                            run_q;
  logic                                            enable_q;
  logic                                            flush;

  // Frame prepared for ingest
  logic                                            plan_start;
  logic                                            plan_valid_q;
  logic                                            plan_setup_q;
  logic                                            plan_sum_q;
  logic                                            plan_ready;
  logic                                            plan_done;
  logic                                            plan_started_q;
  logic                                            frame_run_q;
  logic                                            take_frame_end;
  logic                                            take_frame_first;
  logic        [        CoordW-1:0]                x0_q;
  logic        [        CoordW-1:0]                y0_q;
  logic        [        WidthW-1:0]                width_q;
  logic        [       HeightW-1:0]                height_q;
  logic        [      WordIdxW-1:0]                words_q;
  logic        [         LaneW-1:0]                lane_last_q;
  logic                                            list_q;
  logic        [       StrideW-1:0]                stride_q;
  logic        [      AxiAddrW-1:0]                offset_base_q;
  logic        [      AxiAddrW-1:0]                gain_base_q;
  logic        [      AxiAddrW-1:0]                row_product_q;
  logic        [      AxiAddrW-1:0]                offset_row_q;
  logic        [      AxiAddrW-1:0]                gain_row_q;
  logic        [      AxiAddrW-1:0]                word_offset;
  logic        [       HeightW-1:0]                row_next_q;

  // Row being requested
  logic                                            row_start;
  logic                                            fill_busy_q;
  logic                                            fill_issue_q;
  logic                                            fill_half_q;
  kind_e                                           fill_kind_q;
  logic        [      AxiAddrW-1:0]                fill_addr_q;
  logic        [      AxiAddrW-1:0]                fill_gain_addr_q;
  logic        [      WordIdxW-1:0]                fill_left_q;
  logic        [      WordIdxW-1:0]                fill_word_q;
  logic        [     BurstLenW-1:0]                fill_block_left;
  logic        [     BurstLenW-1:0]                fill_len;
  logic                                            fill_last;
  logic                                            fill_done;

  // Row buffers
  half_state_e [               1:0]                half_state_q;
  logic        [               1:0]                half_issued_q;
  logic        [               1:0]                half_walked_q;
  logic        [               1:0]                half_error_q;
  logic        [               1:0]                half_row_first_q;
  logic        [               1:0]                half_row_last_q;
  logic        [               1:0]                half_list_q;
  logic        [               1:0][ WordIdxW-1:0] half_words_q;
  logic        [               1:0][    LaneW-1:0] half_lane_first_q;
  logic        [               1:0][    LaneW-1:0] half_lane_last_q;
  logic        [               1:0][OutCountW-1:0] half_out_q;
  logic        [               1:0]                half_full;
  logic                                            half_release;
  logic                                            half_release_idx;

  // Read address channel
  logic                                            map_req_valid;
  logic                                            list_req_valid;
  logic        [      AxiAddrW-1:0]                list_req_addr;
  logic        [     BurstLenW-1:0]                list_req_len;
  logic                                            can_load;
  logic                                            grant_map;
  logic                                            grant_list;
  logic                                            prefer_list_q;
  logic                                            arvalid_q;
  logic        [      AxiAddrW-1:0]                araddr_q;
  logic        [       AxiLenW-1:0]                arlen_q;

  // Outstanding bursts, in order
  desc_t       [MaxOutstanding-1:0]                desc_q;
  logic        [MaxOutstanding-1:0]                desc_drop_q;
  logic        [      DescPtrW-1:0]                desc_wr_q;
  logic        [      DescPtrW-1:0]                desc_rd_q;
  logic        [    DescCountW-1:0]                desc_count_q;
  logic                                            desc_push;
  logic                                            desc_pop;
  desc_t                                           desc_new;
  desc_t                                           desc_head;

  // Read data, one register stage from the port
  logic                                            ar_accept;
  logic        [     OutCountW-1:0]                read_open_q;
  logic                                            r_take;
  logic                                            r_valid_q;
  logic        [      AxiDataW-1:0]                r_data_q;
  logic                                            r_error_q;
  logic                                            r_last_q;
  logic        [     BurstLenW-1:0]                beat_q;
  logic                                            beat_drop;
  logic                                            beat_map;
  logic                                            beat_list;
  logic        [      WordIdxW-1:0]                beat_word;
  logic                                            map_done;

  // Buffer writes and reads
  logic                                            ram_offset_wr;
  logic                                            ram_gain_wr;
  logic        [      RamAddrW-1:0]                ram_wr_addr;
  logic                                            ram_rd_en;
  logic        [      RamAddrW-1:0]                ram_rd_addr;
  logic        [      AxiDataW-1:0]                ram_offset_data;
  logic        [      AxiDataW-1:0]                ram_gain_data;
  logic        [               1:0][ AxiDataW-1:0] tail_offset_q;
  logic        [               1:0][ AxiDataW-1:0] tail_gain_q;

  // List walker
  logic                                            walk_done;
  logic                                            walk_error;
  logic                                            walk_error_half;
  logic                                            mask_set_valid;
  logic                                            mask_set_half;
  logic        [      MaskIdxW-1:0]                mask_set_idx;

  // Register the map enable as ingest does, so both agree on every frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      run_q    <= 1'b1;
      enable_q <= regs_cal_live.cal_enable;
    end
  end

  // Drop everything prepared at an abort, and for a frame that has not
  // started at a capture or while the maps are off
  assign flush = ingest_cal_abort || (!frame_run_q && (ingest_regs_capture || !enable_q));

  // Track the frame that ingest takes
  assign take_frame_first = ingest_cal_take && cal_ingest_pix.frame_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_run_q <= 1'b0;
    end else if (flush || take_frame_end) begin
      frame_run_q <= 1'b0;
    end else if (take_frame_first) begin
      frame_run_q <= 1'b1;
    end
  end

  // Start the next frame once the rows of the one before are all requested
  assign plan_start = run_q && !flush && !plan_valid_q && enable_q && !regs_cal_commit_pending;
  assign plan_ready = plan_valid_q && !plan_setup_q && !plan_sum_q;
  assign plan_done = plan_ready && row_next_q == height_q && !fill_busy_q &&
      (plan_started_q || take_frame_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q   <= 1'b0;
      plan_setup_q   <= 1'b0;
      plan_sum_q     <= 1'b0;
      plan_started_q <= 1'b0;
    end else if (flush) begin
      plan_valid_q   <= 1'b0;
      plan_setup_q   <= 1'b0;
      plan_sum_q     <= 1'b0;
      plan_started_q <= 1'b0;
    end else if (plan_start) begin
      plan_valid_q   <= 1'b1;
      plan_setup_q   <= 1'b1;
      plan_sum_q     <= 1'b0;
      plan_started_q <= 1'b0;
    end else begin
      plan_setup_q <= 1'b0;
      plan_sum_q   <= plan_setup_q;
      if (take_frame_first) begin
        plan_started_q <= 1'b1;
      end
      if (plan_done) begin
        plan_valid_q <= 1'b0;
      end
    end
  end

  // Sample the window and the map registers for the whole frame
  always_ff @(posedge clk) begin
    if (plan_start) begin
      x0_q <= regs_cal_cfg.win_x0;
      y0_q <= regs_cal_cfg.win_y0;
      width_q <= regs_cal_cfg.win_width;
      height_q <= regs_cal_cfg.win_height;
      words_q       <= WordIdxW'((WordIdxW + 2)'(regs_cal_cfg.win_x0[LaneW-1:0]) +
                                 (WordIdxW + 2)'(regs_cal_cfg.win_width) +
                                 (WordIdxW + 2)'(MapLanes - 1) >> LaneW);
      lane_last_q <= regs_cal_cfg.win_x0[LaneW-1:0] + regs_cal_cfg.win_width[LaneW-1:0] - 1'b1;
      list_q <= regs_cal_bad_count != '0;
      stride_q <= regs_cal_stride;
      offset_base_q <= regs_cal_offset_base;
      gain_base_q <= regs_cal_gain_base;
    end
  end

  // Find the first sensor row of each map, a multiply and then an add
  always_ff @(posedge clk) begin
    if (plan_setup_q) begin
      row_product_q <= AxiAddrW'(y0_q) * AxiAddrW'(stride_q);
    end
  end

  assign word_offset = AxiAddrW'({x0_q[CoordW-1:LaneW], 3'b000});

  // Step the row addresses as rows are requested
  always_ff @(posedge clk) begin
    if (plan_sum_q) begin
      offset_row_q <= offset_base_q + row_product_q;
      gain_row_q   <= gain_base_q + row_product_q;
    end else if (row_start) begin
      offset_row_q <= offset_row_q + AxiAddrW'(stride_q);
      gain_row_q   <= gain_row_q + AxiAddrW'(stride_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_next_q <= '0;
    end else if (plan_start) begin
      row_next_q <= '0;
    end else if (row_start) begin
      row_next_q <= row_next_q + 1'b1;
    end
  end

  // Take the next free buffer for the next row
  assign row_start = plan_ready && !flush && !fill_busy_q && row_next_q != height_q &&
      half_state_q[fill_half_q] == HalfFree;

  // Split each map row at 128-byte boundaries
  assign fill_block_left = BurstLenW'(BlockBeats) - BurstLenW'(fill_addr_q[6:3]);
  assign fill_len = (WordIdxW'(fill_block_left) < fill_left_q) ? fill_block_left :
      BurstLenW'(fill_left_q);
  assign fill_last = WordIdxW'(fill_len) == fill_left_q;
  assign map_req_valid = fill_busy_q && fill_issue_q;
  assign fill_done = fill_busy_q && !fill_issue_q && half_walked_q[fill_half_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q  <= 1'b0;
      fill_issue_q <= 1'b0;
      fill_half_q  <= 1'b0;
      fill_kind_q  <= KindOffset;
    end else if (flush) begin
      fill_busy_q  <= 1'b0;
      fill_issue_q <= 1'b0;
      fill_half_q  <= 1'b0;
      fill_kind_q  <= KindOffset;
    end else if (row_start) begin
      fill_busy_q  <= 1'b1;
      fill_issue_q <= 1'b1;
      fill_kind_q  <= KindOffset;
    end else begin
      if (grant_map && fill_last) begin
        if (fill_kind_q == KindOffset) begin
          fill_kind_q <= KindGain;
        end else begin
          fill_issue_q <= 1'b0;
        end
      end
      if (fill_done) begin
        fill_busy_q <= 1'b0;
        fill_half_q <= !fill_half_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_start) begin
      fill_addr_q      <= offset_row_q + word_offset;
      fill_gain_addr_q <= gain_row_q + word_offset;
      fill_left_q      <= words_q;
      fill_word_q      <= '0;
    end else if (grant_map) begin
      if (fill_last) begin
        fill_addr_q <= fill_gain_addr_q;
        fill_left_q <= words_q;
        fill_word_q <= '0;
      end else begin
        fill_addr_q <= fill_addr_q + {(AxiAddrW - 3)'(fill_len), 3'b000};
        fill_left_q <= fill_left_q - WordIdxW'(fill_len);
        fill_word_q <= fill_word_q + WordIdxW'(fill_len);
      end
    end
  end

  // Buffer state
  assign map_done = r_valid_q && r_last_q && beat_map;

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic start_here;
    logic grant_here;
    logic done_here;
    assign start_here = row_start && fill_half_q == 1'(h);
    assign grant_here = grant_map && fill_half_q == 1'(h);
    assign done_here = map_done && desc_head.half == 1'(h);
    assign half_full[h] = half_state_q[h] == HalfFull;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_state_q[h]  <= HalfFree;
        half_issued_q[h] <= 1'b0;
        half_walked_q[h] <= 1'b0;
        half_error_q[h]  <= 1'b0;
        half_out_q[h]    <= '0;
      end else if (flush) begin
        half_state_q[h]  <= HalfFree;
        half_issued_q[h] <= 1'b0;
        half_walked_q[h] <= 1'b0;
        half_error_q[h]  <= 1'b0;
        half_out_q[h]    <= '0;
      end else if (start_here) begin
        half_state_q[h]  <= HalfFill;
        half_issued_q[h] <= 1'b0;
        half_walked_q[h] <= 1'b0;
        half_error_q[h]  <= 1'b0;
        half_out_q[h]    <= '0;
      end else begin
        half_out_q[h] <= half_out_q[h] + OutCountW'(grant_here) - OutCountW'(done_here);
        if (grant_here && fill_last && fill_kind_q == KindGain) begin
          half_issued_q[h] <= 1'b1;
        end
        if (walk_done && fill_half_q == 1'(h)) begin
          half_walked_q[h] <= 1'b1;
        end
        if ((beat_map && r_error_q && desc_head.half == 1'(h)) ||
            (walk_error && walk_error_half == 1'(h))) begin
          half_error_q[h] <= 1'b1;
        end
        if (half_state_q[h] == HalfFill && half_issued_q[h] && half_walked_q[h] &&
            half_out_q[h] == '0) begin
          half_state_q[h] <= HalfFull;
        end
        if (half_release && half_release_idx == 1'(h)) begin
          half_state_q[h] <= HalfFree;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (start_here) begin
        half_row_first_q[h]  <= row_next_q == '0;
        half_row_last_q[h]   <= row_next_q == height_q - 1'b1;
        half_list_q[h]       <= list_q;
        half_words_q[h]      <= words_q;
        half_lane_first_q[h] <= x0_q[LaneW-1:0];
        half_lane_last_q[h]  <= lane_last_q;
      end
    end
  end

  // Arbitrate the read address channel, taking turns
  assign can_load = run_q && !flush && (!arvalid_q || m_axi_arready) &&
      desc_count_q != DescCountW'(MaxOutstanding);
  assign grant_map = can_load && map_req_valid && (!list_req_valid || !prefer_list_q);
  assign grant_list = can_load && list_req_valid && !grant_map && !plan_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q     <= 1'b0;
      araddr_q      <= '0;
      arlen_q       <= '0;
      prefer_list_q <= 1'b0;
    end else begin
      if (grant_map || grant_list) begin
        arvalid_q     <= 1'b1;
        araddr_q      <= grant_map ? fill_addr_q : list_req_addr;
        arlen_q       <= AxiLenW'(grant_map ? fill_len : list_req_len) - 1'b1;
        prefer_list_q <= grant_map;
      end else if (m_axi_arready) begin
        arvalid_q <= 1'b0;
      end
    end
  end

  // Queue a descriptor with each burst
  assign desc_push = grant_map || grant_list;
  always_comb begin
    desc_new.kind = grant_map ? fill_kind_q : KindList;
    desc_new.half = fill_half_q;
    desc_new.word = fill_word_q;
  end

  assign desc_head = desc_q[desc_rd_q];
  assign desc_pop  = r_valid_q && r_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_q    <= '0;
      desc_rd_q    <= '0;
      desc_count_q <= '0;
      desc_drop_q  <= '0;
    end else begin
      if (desc_push) begin
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (desc_pop) begin
        desc_rd_q <= desc_rd_q + 1'b1;
      end
      desc_count_q <= desc_count_q + DescCountW'(desc_push) - DescCountW'(desc_pop);
      for (int unsigned i = 0; i < MaxOutstanding; i++) begin
        if (flush || (plan_start && desc_q[i].kind == KindList)) begin
          desc_drop_q[i] <= 1'b1;
        end
        if (desc_push && desc_wr_q == DescPtrW'(i)) begin
          desc_drop_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push) begin
      desc_q[desc_wr_q] <= desc_new;
    end
  end

  // Count accepted bursts until their last beat
  assign ar_accept = arvalid_q && m_axi_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= '0;
    end else begin
      read_open_q <= read_open_q + OutCountW'(ar_accept) - OutCountW'(r_take && m_axi_rlast);
    end
  end

  // Take a beat only while an accepted burst owes one. rready stays high, so
  // a beat that no burst owes is accepted on the port and dropped here.
  assign r_take = m_axi_rvalid && m_axi_rready && read_open_q != '0;

  // Register the read data, then route it by its descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_data_q  <= m_axi_rdata;
      r_error_q <= m_axi_rresp != RespOkay;
      r_last_q  <= m_axi_rlast;
    end
  end

  // Beats of a dropped burst go nowhere
  assign beat_drop = desc_drop_q[desc_rd_q] || flush || (plan_start && desc_head.kind == KindList);
  assign beat_map  = r_valid_q && !beat_drop && desc_head.kind != KindList;
  assign beat_list = r_valid_q && !beat_drop && desc_head.kind == KindList;
  assign beat_word = desc_head.word + WordIdxW'(beat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (desc_pop) begin
      beat_q <= '0;
    end else if (r_valid_q) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  assign ram_wr_addr = {desc_head.half, beat_word[RamIdxW-1:0]};
  assign ram_offset_wr = beat_map && desc_head.kind == KindOffset &&
      beat_word < WordIdxW'(RamWords);
  assign ram_gain_wr = beat_map && desc_head.kind == KindGain && beat_word < WordIdxW'(RamWords);

  // Keep the last word of a full misaligned row beside the RAM
  for (genvar h = 0; h < 2; h++) begin : g_tail
    always_ff @(posedge clk) begin
      if (beat_map && desc_head.half == 1'(h) && beat_word >= WordIdxW'(RamWords)) begin
        if (desc_head.kind == KindOffset) begin
          tail_offset_q[h] <= r_data_q;
        end else begin
          tail_gain_q[h] <= r_data_q;
        end
      end
    end
  end

  pxt_ram_1r1w #(
      .Depth(2 * RamWords),
      .Width(AxiDataW)
  ) u_offset_ram (
      .clk    (clk),
      .wr_en  (ram_offset_wr),
      .wr_addr(ram_wr_addr),
      .wr_data(r_data_q),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_offset_data)
  );

  pxt_ram_1r1w #(
      .Depth(2 * RamWords),
      .Width(AxiDataW)
  ) u_gain_ram (
      .clk    (clk),
      .wr_en  (ram_gain_wr),
      .wr_addr(ram_wr_addr),
      .wr_data(r_data_q),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_gain_data)
  );

  // Walk the bad-pixel list beside the map reads
  pxt_cal_list u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .plan_start     (plan_start),
      .plan_base      (regs_cal_bad_base),
      .plan_count     (regs_cal_bad_count),
      .list_req_valid (list_req_valid),
      .list_req_addr  (list_req_addr),
      .list_req_len   (list_req_len),
      .list_req_grant (grant_list),
      .beat_valid     (beat_list),
      .beat_data      (r_data_q),
      .beat_error     (r_error_q),
      .walk_start     (row_start),
      .walk_row       ({1'b0, y0_q} + (CoordW + 1)'(row_next_q)),
      .walk_x0        (x0_q),
      .walk_width     (width_q),
      .walk_half      (fill_half_q),
      .walk_done      (walk_done),
      .walk_error     (walk_error),
      .walk_error_half(walk_error_half),
      .mask_set_valid (mask_set_valid),
      .mask_set_half  (mask_set_half),
      .mask_set_idx   (mask_set_idx)
  );

  // Hand the prepared rows to ingest
  pxt_cal_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run_q),
      .flush           (flush),
      .half_full       (half_full),
      .half_error      (half_error_q),
      .half_row_first  (half_row_first_q),
      .half_row_last   (half_row_last_q),
      .half_list       (half_list_q),
      .half_words      (half_words_q),
      .half_lane_first (half_lane_first_q),
      .half_lane_last  (half_lane_last_q),
      .half_release    (half_release),
      .half_release_idx(half_release_idx),
      .mask_set_valid  (mask_set_valid),
      .mask_set_half   (mask_set_half),
      .mask_set_idx    (mask_set_idx),
      .ram_rd_en       (ram_rd_en),
      .ram_rd_addr     (ram_rd_addr),
      .ram_offset_data (ram_offset_data),
      .ram_gain_data   (ram_gain_data),
      .tail_offset     (tail_offset_q),
      .tail_gain       (tail_gain_q),
      .cal_ingest_valid(cal_ingest_valid),
      .cal_ingest_pix  (cal_ingest_pix),
      .ingest_cal_take (ingest_cal_take),
      .take_frame_end  (take_frame_end)
  );

  assign m_axi_arvalid = arvalid_q;
  assign m_axi_arid    = '0;
  assign m_axi_araddr  = araddr_q;
  assign m_axi_arlen   = arlen_q;
  assign m_axi_arsize  = SizeBeat;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CacheModifiable;
  assign m_axi_arprot  = '0;
  assign m_axi_arqos   = '0;
  assign m_axi_rready  = run_q;

endmodule
