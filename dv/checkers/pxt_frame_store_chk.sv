// Frame store checker

// The reset is both an asynchronous flop reset and the assertions' disable
/* verilator lint_off SYNCASYNCNET */
module pxt_frame_store_chk
  import pxt_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           store_ingest_bank_free,
    input logic            [   BankW-1:0] store_ingest_bank,
    input logic                           ingest_store_wr_valid,
    // Only the start flag of the beat is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_pix_wr_t                    ingest_store_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [ HeightW-1:0] ingest_store_height,
    input logic                           det_store_req_valid,
    input logic                           det_store_req_ready,
    input pxt_seg_req_t                   det_store_req,
    input logic                           store_det_resp_valid,
    input pxt_seg_resp_t                  store_det_resp,
    input logic                           det_store_release,
    input logic            [   BankW-1:0] det_store_release_bank,
    input logic                           match_store_req_valid,
    input logic                           match_store_req_ready,
    input pxt_seg_req_t                   match_store_req,
    input logic                           store_match_resp_valid,
    input pxt_seg_resp_t                  store_match_resp,
    input logic                           match_store_release,
    input logic            [   BankW-1:0] match_store_release_bank,
    input logic                           state_store_req_valid,
    input logic                           state_store_req_ready,
    input pxt_seg_req_t                   state_store_req,
    input logic                           store_state_resp_valid,
    input pxt_seg_resp_t                  store_state_resp,
    input logic                           state_store_release,
    input logic            [   BankW-1:0] state_store_release_bank,
    input pxt_bank_state_t [NumBanks-1:0] store_all_bank_state,
    input logic                           write_valid,
    input logic            [   BankW-1:0] write_bank,
    input logic                           det_read_valid_s1,
    input logic            [   BankW-1:0] det_read_bank_s1,
    input logic                           match_read_valid_s1,
    input logic            [   BankW-1:0] match_read_bank_s1,
    input logic                           state_read_valid_s1,
    input logic            [   BankW-1:0] state_read_bank_s1
);

  localparam int unsigned RespLatency = 4;

  logic                                           started_q;
  logic                                           frame_alloc;
  logic                                           det_fire;
  logic                                           match_fire;
  logic                                           state_fire;
  logic                                           det_wait_q;
  logic                                           match_wait_q;
  logic                                           state_wait_q;
  pxt_seg_req_t                                   det_req_q;
  pxt_seg_req_t                                   match_req_q;
  pxt_seg_req_t                                   state_req_q;
  logic            [RespLatency-1:0]              det_fire_q;
  logic            [RespLatency-1:0]              match_fire_q;
  logic            [RespLatency-1:0]              state_fire_q;
  // Not every flag of these is checked
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_bank_state_t                                det_state;
  pxt_bank_state_t                                match_state;
  pxt_bank_state_t                                state_state;
  pxt_bank_state_t                                det_release_state;
  pxt_bank_state_t                                match_release_state;
  pxt_bank_state_t                                state_release_state;
  pxt_bank_state_t                                write_state;
  /* verilator lint_on UNUSEDSIGNAL */
  pxt_bank_state_t [   NumBanks-1:0]              state_q;
  logic                                           det_inside;
  logic                                           match_inside;
  logic                                           state_inside;
  logic                                           det_written;
  logic                                           match_written;
  logic                                           state_written;
  logic                                           det_resp_clean;
  logic                                           match_resp_clean;
  logic                                           state_resp_clean;
  logic            [   NumBanks-1:0]              allocated_q;
  logic            [   NumBanks-1:0][HeightW-1:0] height_q;

  assign frame_alloc = ingest_store_wr_valid && ingest_store_wr.sof && store_ingest_bank_free;
  assign det_fire = det_store_req_valid && det_store_req_ready;
  assign match_fire = match_store_req_valid && match_store_req_ready;
  assign state_fire = state_store_req_valid && state_store_req_ready;

  // Pick the bank state of each request, release and write
  assign det_state = store_all_bank_state[det_store_req.bank];
  assign match_state = store_all_bank_state[match_store_req.bank];
  assign state_state = store_all_bank_state[state_store_req.bank];
  assign det_release_state = store_all_bank_state[det_store_release_bank];
  assign match_release_state = store_all_bank_state[match_store_release_bank];
  assign state_release_state = store_all_bank_state[state_store_release_bank];
  assign write_state = store_all_bank_state[write_bank];

  // Rows inside the window and already written
  assign det_inside = !det_store_req.row[ReadYW-1] &&
      det_store_req.row[HeightW-1:0] < height_q[det_store_req.bank];
  assign match_inside = !match_store_req.row[ReadYW-1] &&
      match_store_req.row[HeightW-1:0] < height_q[match_store_req.bank];
  assign state_inside = !state_store_req.row[ReadYW-1] &&
      state_store_req.row[HeightW-1:0] < height_q[state_store_req.bank];
  assign det_written = det_state.rows > det_store_req.row[HeightW-1:0] ||
      det_state.complete || det_state.aborted;
  assign match_written = match_state.rows > match_store_req.row[HeightW-1:0] ||
      match_state.complete || match_state.aborted;
  assign state_written = state_state.rows > state_store_req.row[HeightW-1:0] ||
      state_state.complete || state_state.aborted;

  // Zero in every invalid lane
  function automatic logic lanes_clean(pxt_seg_resp_t resp);
    for (int lane = 0; lane < SegPixels; lane++) begin
      if (!resp.pix_valid[lane] && resp.pix[lane] != '0) begin
        return 1'b0;
      end
    end
    return !(resp.aborted && resp.pix_valid != '0);
  endfunction

  assign det_resp_clean   = lanes_clean(store_det_resp);
  assign match_resp_clean = lanes_clean(store_match_resp);
  assign state_resp_clean = lanes_clean(store_state_resp);

  // Keep the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q    <= 1'b0;
      det_wait_q   <= 1'b0;
      match_wait_q <= 1'b0;
      state_wait_q <= 1'b0;
      det_req_q    <= '0;
      match_req_q  <= '0;
      state_req_q  <= '0;
      det_fire_q   <= '0;
      match_fire_q <= '0;
      state_fire_q <= '0;
      state_q      <= '0;
    end else begin
      started_q    <= 1'b1;
      det_wait_q   <= det_store_req_valid && !det_store_req_ready;
      match_wait_q <= match_store_req_valid && !match_store_req_ready;
      state_wait_q <= state_store_req_valid && !state_store_req_ready;
      det_req_q    <= det_store_req;
      match_req_q  <= match_store_req;
      state_req_q  <= state_store_req;
      det_fire_q   <= {det_fire_q[RespLatency-2:0], det_fire};
      match_fire_q <= {match_fire_q[RespLatency-2:0], match_fire};
      state_fire_q <= {state_fire_q[RespLatency-2:0], state_fire};
      state_q      <= store_all_bank_state;
    end
  end

  // Track allocations seen at the ports
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_track
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        allocated_q[bank] <= 1'b0;
        height_q[bank]    <= '0;
      end else if (frame_alloc && store_ingest_bank == BankW'(bank)) begin
        allocated_q[bank] <= 1'b1;
        height_q[bank]    <= ingest_store_height;
      end else if (!store_all_bank_state[bank].busy) begin
        allocated_q[bank] <= 1'b0;
      end
    end
  end

  // Request handshakes
  a_det_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && det_wait_q |-> det_store_req_valid && det_store_req == det_req_q)
  else $error("pxt_frame_store_chk %m: detector request dropped or changed before ready");

  a_match_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && match_wait_q |-> match_store_req_valid && match_store_req == match_req_q)
  else $error("pxt_frame_store_chk %m: matcher request dropped or changed before ready");

  a_state_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && state_wait_q |-> state_store_req_valid && state_store_req == state_req_q)
  else $error("pxt_frame_store_chk %m: state request dropped or changed before ready");

  a_det_req_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && det_store_req_valid |-> !det_store_req.x[0])
  else $error("pxt_frame_store_chk %m: detector request at odd x %0d", det_store_req.x);

  a_match_req_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && match_store_req_valid |-> !match_store_req.x[0])
  else $error("pxt_frame_store_chk %m: matcher request at odd x %0d", match_store_req.x);

  a_state_req_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && state_store_req_valid |-> !state_store_req.x[0])
  else $error("pxt_frame_store_chk %m: state request at odd x %0d", state_store_req.x);

  // Hold a request for a free bank until the bank is allocated
  a_det_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && det_store_req_valid && !det_state.busy |-> !det_store_req_ready)
  else
    $error("pxt_frame_store_chk %m: detector request for free bank %0d taken", det_store_req.bank);

  a_match_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && match_store_req_valid && !match_state.busy |-> !match_store_req_ready)
  else
    $error("pxt_frame_store_chk %m: matcher request for free bank %0d taken", match_store_req.bank);

  a_state_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && state_store_req_valid && !state_state.busy |-> !state_store_req_ready)
  else
    $error("pxt_frame_store_chk %m: state request for free bank %0d taken", state_store_req.bank);

  // Watermark on accepted requests
  a_det_watermark :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && det_fire && det_inside |-> det_written)
  else $error("pxt_frame_store_chk %m: detector read of row %0d too early", det_store_req.row);

  a_match_watermark :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && match_fire && match_inside |-> match_written)
  else $error("pxt_frame_store_chk %m: matcher read of row %0d too early", match_store_req.row);

  a_state_watermark :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && state_fire && state_inside |-> state_written)
  else $error("pxt_frame_store_chk %m: state read of row %0d too early", state_store_req.row);

  // Responses
  a_det_resp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> store_det_resp_valid == det_fire_q[RespLatency-1])
  else $error("pxt_frame_store_chk %m: detector response out of step with its request");

  a_match_resp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> store_match_resp_valid == match_fire_q[RespLatency-1])
  else $error("pxt_frame_store_chk %m: matcher response out of step with its request");

  a_state_resp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> store_state_resp_valid == state_fire_q[RespLatency-1])
  else $error("pxt_frame_store_chk %m: state response out of step with its request");

  a_det_resp_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && store_det_resp_valid |-> det_resp_clean)
  else $error("pxt_frame_store_chk %m: detector response has data in an invalid lane");

  a_match_resp_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && store_match_resp_valid |-> match_resp_clean)
  else $error("pxt_frame_store_chk %m: matcher response has data in an invalid lane");

  a_state_resp_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && store_state_resp_valid |-> state_resp_clean)
  else $error("pxt_frame_store_chk %m: state response has data in an invalid lane");

  // Allocation and release
  a_sof_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && ingest_store_wr_valid && ingest_store_wr.sof |-> store_ingest_bank_free)
  else $error("pxt_frame_store_chk %m: start of frame while bank %0d is busy", store_ingest_bank);

  a_det_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && det_store_release |-> det_release_state.busy && det_release_state.complete)
  else
    $error(
        "pxt_frame_store_chk %m: detector release of bank %0d before it is complete",
        det_store_release_bank
    );

  a_match_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && match_store_release |-> match_release_state.busy &&
      match_release_state.complete)
  else
    $error(
        "pxt_frame_store_chk %m: matcher release of bank %0d before it is complete",
        match_store_release_bank
    );

  a_state_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && state_store_release |-> state_release_state.busy &&
      state_release_state.complete)
  else
    $error(
        "pxt_frame_store_chk %m: state release of bank %0d before it is complete",
        state_store_release_bank
    );

  // Writes only into the frame being written
  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && write_valid |-> allocated_q[write_bank] && write_state.busy &&
      !write_state.complete && !write_state.aborted)
  else $error("pxt_frame_store_chk %m: write to bank %0d outside its frame", write_bank);

  // ---- Formal properties (also proved in dv/formal/pxt_frame_store_prop.sv) ----

  logic [NumBanks-1:0] det_released_q;
  logic [NumBanks-1:0] match_released_q;
  logic [NumBanks-1:0] state_released_q;
  logic [NumBanks-1:0] det_holds_q;
  logic [NumBanks-1:0] match_holds_q;
  logic [NumBanks-1:0] state_holds_q;

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && frame_alloc |-> !store_all_bank_state[store_ingest_bank].busy)
  else $error("pxt_frame_store_chk %m: bank %0d allocated while busy", store_ingest_bank);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_release
    // Note the releases of the frame in the bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        det_released_q[bank]   <= 1'b0;
        match_released_q[bank] <= 1'b0;
        state_released_q[bank] <= 1'b0;
      end else if (!store_all_bank_state[bank].busy) begin
        det_released_q[bank]   <= 1'b0;
        match_released_q[bank] <= 1'b0;
        state_released_q[bank] <= 1'b0;
      end else begin
        if (det_store_release && det_store_release_bank == BankW'(bank)) begin
          det_released_q[bank] <= 1'b1;
        end
        if (match_store_release && match_store_release_bank == BankW'(bank)) begin
          match_released_q[bank] <= 1'b1;
        end
        if (state_store_release && state_store_release_bank == BankW'(bank)) begin
          state_released_q[bank] <= 1'b1;
        end
      end
    end

    // A reader holds a bank from its first accepted request until its release
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        det_holds_q[bank]   <= 1'b0;
        match_holds_q[bank] <= 1'b0;
        state_holds_q[bank] <= 1'b0;
      end else begin
        if (det_store_release && det_store_release_bank == BankW'(bank)) begin
          det_holds_q[bank] <= 1'b0;
        end else if (det_fire && det_store_req.bank == BankW'(bank)) begin
          det_holds_q[bank] <= 1'b1;
        end
        if (match_store_release && match_store_release_bank == BankW'(bank)) begin
          match_holds_q[bank] <= 1'b0;
        end else if (match_fire && match_store_req.bank == BankW'(bank)) begin
          match_holds_q[bank] <= 1'b1;
        end
        if (state_store_release && state_store_release_bank == BankW'(bank)) begin
          state_holds_q[bank] <= 1'b0;
        end else if (state_fire && state_store_req.bank == BankW'(bank)) begin
          state_holds_q[bank] <= 1'b1;
        end
      end
    end

    // No new frame, so no write of one, goes into a bank that a reader holds
    a_no_reuse :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && frame_alloc && store_ingest_bank == BankW'(bank) |->
        !det_holds_q[bank] && !match_holds_q[bank] && !state_holds_q[bank])
    else $error("pxt_frame_store_chk %m: bank %0d reused while a reader holds it", bank);

    a_free_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && state_q[bank].busy && !store_all_bank_state[bank].busy |->
        det_released_q[bank] && match_released_q[bank] && state_released_q[bank])
    else $error("pxt_frame_store_chk %m: bank %0d freed before all readers released it", bank);
  end

  // ---- End of formal properties ----

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    /* verilator lint_off UNUSEDSIGNAL */
    pxt_bank_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            write_here;
    logic            det_here;
    logic            match_here;
    logic            state_here;

    assign state = store_all_bank_state[bank];

    assign write_here = write_valid && write_bank == BankW'(bank);
    assign det_here = det_read_valid_s1 && det_read_bank_s1 == BankW'(bank);
    assign match_here = match_read_valid_s1 && match_read_bank_s1 == BankW'(bank);
    assign state_here = state_read_valid_s1 && state_read_bank_s1 == BankW'(bank);

    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q |-> 32'(write_here) + 32'(det_here) + 32'(match_here) + 32'(state_here) <= 1)
    else $error("pxt_frame_store_chk %m: two accesses to bank %0d in one cycle", bank);

    a_watermark_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && state.busy && state_q[bank].busy |->
        state.rows >= state_q[bank].rows && (state.complete || !state_q[bank].complete) &&
        (state.aborted || !state_q[bank].aborted))
    else $error("pxt_frame_store_chk %m: watermark of bank %0d went back", bank);

    a_free_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && !state.busy |-> !state.complete && !state.aborted && state.rows == '0)
    else $error("pxt_frame_store_chk %m: free bank %0d keeps frame state", bank);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
