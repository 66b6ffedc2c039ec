// Frame store formal properties

module pxt_frame_store_prop
  import pxt_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           store_ingest_bank_free,
    input logic            [   BankW-1:0] store_ingest_bank,
    input logic                           ingest_store_wr_valid,
    // Only the start flag and the row of a beat are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_pix_wr_t                    ingest_store_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [ HeightW-1:0] ingest_store_height,
    input logic                           det_store_req_valid,
    input logic                           det_store_req_ready,
    // Only the bank and the row of a request are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_seg_req_t                   det_store_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           store_det_resp_valid,
    input logic                           det_store_release,
    input logic            [   BankW-1:0] det_store_release_bank,
    input logic                           match_store_req_valid,
    input logic                           match_store_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_seg_req_t                   match_store_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           store_match_resp_valid,
    input logic                           match_store_release,
    input logic            [   BankW-1:0] match_store_release_bank,
    input logic                           state_store_req_valid,
    input logic                           state_store_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_seg_req_t                   state_store_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           store_state_resp_valid,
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

  logic                                           frame_alloc;
  logic                                           det_fire;
  logic                                           match_fire;
  logic                                           state_fire;
  logic            [   NumBanks-1:0]              busy;
  logic            [   NumBanks-1:0]              busy_q;
  logic            [   NumBanks-1:0][HeightW-1:0] rows_q;
  logic            [   NumBanks-1:0]              complete_q;
  logic            [   NumBanks-1:0]              aborted_q;
  logic            [   NumBanks-1:0][HeightW-1:0] height_q;
  logic            [   NumBanks-1:0]              det_released_q;
  logic            [   NumBanks-1:0]              match_released_q;
  logic            [   NumBanks-1:0]              state_released_q;
  logic            [   NumBanks-1:0]              det_holds_q;
  logic            [   NumBanks-1:0]              match_holds_q;
  logic            [   NumBanks-1:0]              state_holds_q;
  logic            [RespLatency-1:0]              det_fire_q;
  logic            [RespLatency-1:0]              match_fire_q;
  logic            [RespLatency-1:0]              state_fire_q;
  logic            [         YW-1:0]              last_y_q;
  // The calibration flag is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_bank_state_t                                det_state;
  pxt_bank_state_t                                match_state;
  pxt_bank_state_t                                state_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           det_inside;
  logic                                           match_inside;
  logic                                           state_inside;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign frame_alloc = ingest_store_wr_valid && ingest_store_wr.sof && store_ingest_bank_free;
  assign det_fire    = det_store_req_valid && det_store_req_ready;
  assign match_fire  = match_store_req_valid && match_store_req_ready;
  assign state_fire  = state_store_req_valid && state_store_req_ready;
  assign det_state   = store_all_bank_state[det_store_req.bank];
  assign match_state = store_all_bank_state[match_store_req.bank];
  assign state_state = store_all_bank_state[state_store_req.bank];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_busy
    assign busy[bank] = store_all_bank_state[bank].busy;
  end

  // Rows inside the window latched at allocation
  assign det_inside = !det_store_req.row[ReadYW-1] &&
      det_store_req.row[HeightW-1:0] < height_q[det_store_req.bank];
  assign match_inside = !match_store_req.row[ReadYW-1] &&
      match_store_req.row[HeightW-1:0] < height_q[match_store_req.bank];
  assign state_inside = !state_store_req.row[ReadYW-1] &&
      state_store_req.row[HeightW-1:0] < height_q[state_store_req.bank];

  // Keep the previous cycle, the heights and the releases of each frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q           <= '0;
      rows_q           <= '0;
      complete_q       <= '0;
      aborted_q        <= '0;
      height_q         <= '0;
      det_released_q   <= '0;
      match_released_q <= '0;
      state_released_q <= '0;
      det_holds_q      <= '0;
      match_holds_q    <= '0;
      state_holds_q    <= '0;
      det_fire_q       <= '0;
      match_fire_q     <= '0;
      state_fire_q     <= '0;
      last_y_q         <= '0;
    end else begin
      det_fire_q   <= {det_fire_q[RespLatency-2:0], det_fire};
      match_fire_q <= {match_fire_q[RespLatency-2:0], match_fire};
      state_fire_q <= {state_fire_q[RespLatency-2:0], state_fire};
      if (ingest_store_wr_valid) begin
        last_y_q <= ingest_store_wr.y;
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        busy_q[bank]     <= store_all_bank_state[bank].busy;
        rows_q[bank]     <= store_all_bank_state[bank].rows;
        complete_q[bank] <= store_all_bank_state[bank].complete;
        aborted_q[bank]  <= store_all_bank_state[bank].aborted;
        if (frame_alloc && store_ingest_bank == BankW'(bank)) begin
          height_q[bank] <= ingest_store_height;
        end
        if (!busy[bank]) begin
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
        // Hold from the first accepted request to the release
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
  end

  // Environment: ingest and reader rules of the frame store document
  always_comb begin
    if (rst_n) begin
      assume (!(ingest_store_wr_valid && ingest_store_wr.sof) || store_ingest_bank_free);
      assume (!ingest_store_wr_valid || ingest_store_wr.sof || ingest_store_wr.y >= last_y_q);
      assume (!det_store_release ||
              (store_all_bank_state[det_store_release_bank].busy &&
               store_all_bank_state[det_store_release_bank].complete &&
               !det_released_q[det_store_release_bank]));
      assume (!match_store_release ||
              (store_all_bank_state[match_store_release_bank].busy &&
               store_all_bank_state[match_store_release_bank].complete &&
               !match_released_q[match_store_release_bank]));
      assume (!state_store_release ||
              (store_all_bank_state[state_store_release_bank].busy &&
               store_all_bank_state[state_store_release_bank].complete &&
               !state_released_q[state_store_release_bank]));
      // A reader requests no bank that it has released or releases in the cycle
      assume (!det_store_req_valid || !(det_released_q[det_store_req.bank] ||
              (det_store_release && det_store_release_bank == det_store_req.bank)));
      assume (!match_store_req_valid || !(match_released_q[match_store_req.bank] ||
              (match_store_release && match_store_release_bank == match_store_req.bank)));
      assume (!state_store_req_valid || !(state_released_q[state_store_req.bank] ||
              (state_store_release && state_store_release_bank == state_store_req.bank)));
    end
  end

  // Allocation, reads and responses
  always_comb begin
    if (rst_n) begin
      assert (!frame_alloc || !busy[store_ingest_bank]);
      assert (!(det_fire && det_inside) ||
              det_state.rows > det_store_req.row[HeightW-1:0] ||
              det_state.complete || det_state.aborted);
      assert (!(match_fire && match_inside) ||
              match_state.rows > match_store_req.row[HeightW-1:0] ||
              match_state.complete || match_state.aborted);
      assert (!det_fire || det_state.busy);
      assert (!match_fire || match_state.busy);
      assert (!(state_fire && state_inside) ||
              state_state.rows > state_store_req.row[HeightW-1:0] ||
              state_state.complete || state_state.aborted);
      assert (!state_fire || state_state.busy);
      assert (store_state_resp_valid == state_fire_q[RespLatency-1]);
      assert (store_det_resp_valid == det_fire_q[RespLatency-1]);
      assert (store_match_resp_valid == match_fire_q[RespLatency-1]);
      assert (!write_valid || (busy[write_bank] &&
              !store_all_bank_state[write_bank].complete &&
              !store_all_bank_state[write_bank].aborted));
    end
  end

  // Reach a freed bank, an abort, a held request, an early row read and a bank
  // that only the state port still holds
  always_comb begin
    if (rst_n) begin
      cover (busy_q[0] && !busy[0]);
      cover (busy_q[1] && !busy[1] && aborted_q[1]);
      cover (det_store_req_valid && !det_store_req_ready && det_state.busy);
      cover (det_fire && det_inside && !det_state.complete);
      cover (match_fire && match_inside && !match_state.complete);
      cover (state_fire && state_inside && !state_state.complete);
      cover (busy[0] && det_released_q[0] && match_released_q[0] && !state_released_q[0]);
    end
  end

  // Bank state, release and ownership
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    /* verilator lint_off UNUSEDSIGNAL */
    pxt_bank_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            write_here;
    logic            det_here;
    logic            match_here;
    logic            state_here;
    logic            alloc_here;

    assign state      = store_all_bank_state[bank];
    assign write_here = write_valid && write_bank == BankW'(bank);
    assign det_here   = det_read_valid_s1 && det_read_bank_s1 == BankW'(bank);
    assign match_here = match_read_valid_s1 && match_read_bank_s1 == BankW'(bank);
    assign state_here = state_read_valid_s1 && state_read_bank_s1 == BankW'(bank);
    assign alloc_here = frame_alloc && store_ingest_bank == BankW'(bank);

    always_comb begin
      if (rst_n) begin
        assert (!(busy_q[bank] && !state.busy) ||
                (det_released_q[bank] && match_released_q[bank] && state_released_q[bank]));
        assert (!alloc_here || !(det_holds_q[bank] || match_holds_q[bank] || state_holds_q[bank]));
        assert (!(busy_q[bank] && state.busy) || state.rows >= rows_q[bank]);
        assert (!(busy_q[bank] && state.busy) || state.complete || !complete_q[bank]);
        assert (!(busy_q[bank] && state.busy) || state.aborted || !aborted_q[bank]);
        assert (state.busy || (!state.complete && !state.aborted && state.rows == '0));
        assert (3'(write_here) + 3'(det_here) + 3'(match_here) + 3'(state_here) <= 3'd1);
      end
    end
  end

endmodule

bind pxt_frame_store pxt_frame_store_prop u_pxt_frame_store_prop (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .store_ingest_bank_free  (store_ingest_bank_free),
    .store_ingest_bank       (store_ingest_bank),
    .ingest_store_wr_valid   (ingest_store_wr_valid),
    .ingest_store_wr         (ingest_store_wr),
    .ingest_store_height     (ingest_store_height),
    .det_store_req_valid     (det_store_req_valid),
    .det_store_req_ready     (det_store_req_ready),
    .det_store_req           (det_store_req),
    .store_det_resp_valid    (store_det_resp_valid),
    .det_store_release       (det_store_release),
    .det_store_release_bank  (det_store_release_bank),
    .match_store_req_valid   (match_store_req_valid),
    .match_store_req_ready   (match_store_req_ready),
    .match_store_req         (match_store_req),
    .store_match_resp_valid  (store_match_resp_valid),
    .match_store_release     (match_store_release),
    .match_store_release_bank(match_store_release_bank),
    .state_store_req_valid   (state_store_req_valid),
    .state_store_req_ready   (state_store_req_ready),
    .state_store_req         (state_store_req),
    .store_state_resp_valid  (store_state_resp_valid),
    .state_store_release     (state_store_release),
    .state_store_release_bank(state_store_release_bank),
    .store_all_bank_state    (store_all_bank_state),
    .write_valid             (write_valid),
    .write_bank              (write_bank),
    .det_read_valid_s1       (det_read_valid_s1),
    .det_read_bank_s1        (det_read_bank_s1),
    .match_read_valid_s1     (match_read_valid_s1),
    .match_read_bank_s1      (match_read_bank_s1),
    .state_read_valid_s1     (state_read_valid_s1),
    .state_read_bank_s1      (state_read_bank_s1)
);
