// Frame store

module pxt_frame_store
  import pxt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           store_ingest_bank_free,
    output logic            [   BankW-1:0] store_ingest_bank,
    input  logic                           ingest_store_wr_valid,
    input  pxt_pix_wr_t                    ingest_store_wr,
    input  logic            [  WidthW-1:0] ingest_store_width,
    input  logic            [ HeightW-1:0] ingest_store_height,
    input  logic                           ingest_store_abort,
    input  logic                           ingest_store_cal_error,
    input  logic                           det_store_req_valid,
    output logic                           det_store_req_ready,
    input  pxt_seg_req_t                   det_store_req,
    output logic                           store_det_resp_valid,
    output pxt_seg_resp_t                  store_det_resp,
    input  logic                           det_store_release,
    input  logic            [   BankW-1:0] det_store_release_bank,
    input  logic                           match_store_req_valid,
    output logic                           match_store_req_ready,
    input  pxt_seg_req_t                   match_store_req,
    output logic                           store_match_resp_valid,
    output pxt_seg_resp_t                  store_match_resp,
    input  logic                           match_store_release,
    input  logic            [   BankW-1:0] match_store_release_bank,
    input  logic                           state_store_req_valid,
    output logic                           state_store_req_ready,
    input  pxt_seg_req_t                   state_store_req,
    output logic                           store_state_resp_valid,
    output pxt_seg_resp_t                  store_state_resp,
    input  logic                           state_store_release,
    input  logic            [   BankW-1:0] state_store_release_bank,
    output pxt_bank_state_t [NumBanks-1:0] store_all_bank_state
);

  localparam int unsigned WordW = WordPixels * PixW;
  localparam int unsigned ColumnW = XW - SegAddrW;
  localparam int unsigned ShiftW = $clog2(SegWords);
  localparam int unsigned RamDepth = MaxHeight * SegWords;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  // Bank state
  logic            [NumBanks-1:0]                          busy_q;
  logic            [NumBanks-1:0]                          complete_q;
  logic            [NumBanks-1:0]                          aborted_q;
  logic            [NumBanks-1:0]                          cal_error_q;
  logic            [   BankW-1:0]                          cal_error_bank;
  logic            [NumBanks-1:0][ HeightW-1:0]            rows_q;
  logic            [NumBanks-1:0][  WidthW-1:0]            width_q;
  logic            [NumBanks-1:0][ HeightW-1:0]            height_q;
  logic            [NumBanks-1:0]                          det_released_q;
  logic            [NumBanks-1:0]                          match_released_q;
  logic            [NumBanks-1:0]                          state_released_q;
  logic            [   BankW-1:0]                          next_bank_q;
  pxt_bank_state_t [NumBanks-1:0]                          bank_state;

  // Writer
  logic                                                    frame_alloc;
  logic            [   BankW-1:0]                          frame_bank;
  logic                                                    frame_abort;
  logic                                                    write_next_valid;
  logic                                                    write_valid;
  logic            [   BankW-1:0]                          write_bank;
  logic            [RamAddrW-1:0]                          write_addr;
  logic            [SegWords-1:0][   WordW-1:0]            write_data;
  logic                                                    write_row_done;
  logic                                                    write_frame_done;
  logic            [      YW-1:0]                          write_row;

  // Readers
  logic                                                    det_claim_valid;
  logic            [   BankW-1:0]                          det_claim_bank;
  logic                                                    det_read_valid_s1;
  logic            [   BankW-1:0]                          det_read_bank_s1;
  logic            [      YW-1:0]                          det_read_row_s1;
  logic            [ ColumnW-1:0]                          det_read_column_s1;
  logic            [ ColumnW-1:0]                          det_read_column_next_s1;
  logic            [  ShiftW-1:0]                          det_read_shift_s1;
  logic                                                    match_claim_valid;
  logic            [   BankW-1:0]                          match_claim_bank;
  logic                                                    match_read_valid_s1;
  logic            [   BankW-1:0]                          match_read_bank_s1;
  logic            [      YW-1:0]                          match_read_row_s1;
  logic            [ ColumnW-1:0]                          match_read_column_s1;
  logic            [ ColumnW-1:0]                          match_read_column_next_s1;
  logic            [  ShiftW-1:0]                          match_read_shift_s1;
  // The state claim has no lower-priority reader to block
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                    state_claim_valid;
  logic            [   BankW-1:0]                          state_claim_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    state_read_valid_s1;
  logic            [   BankW-1:0]                          state_read_bank_s1;
  logic            [      YW-1:0]                          state_read_row_s1;
  logic            [ ColumnW-1:0]                          state_read_column_s1;
  logic            [ ColumnW-1:0]                          state_read_column_next_s1;
  logic            [  ShiftW-1:0]                          state_read_shift_s1;
  logic            [NumBanks-1:0]                          det_claim;
  logic            [NumBanks-1:0]                          match_claim;

  // Macros
  logic            [SegWords-1:0]                          det_wrap;
  logic            [SegWords-1:0]                          match_wrap;
  logic            [SegWords-1:0]                          state_wrap;
  logic            [NumBanks-1:0]                          bank_read_s1;
  logic            [NumBanks-1:0]                          bank_read_s2;
  logic            [NumBanks-1:0][SegWords-1:0][WordW-1:0] bank_rdata;
  logic            [NumBanks-1:0][SegWords-1:0][WordW-1:0] bank_words_s3;

  // Offer the next bank in turn
  assign store_ingest_bank_free = !busy_q[next_bank_q];
  assign store_ingest_bank      = next_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_bank_q <= '0;
    end else if (frame_alloc) begin
      next_bank_q <= next_bank_q + BankW'(1);
    end
  end

  // Abort only a frame that is still being written
  assign frame_abort = ingest_store_abort && busy_q[frame_bank] && !complete_q[frame_bank] &&
      !aborted_q[frame_bank];

  // Mark the bank of the frame the flagged pixel belongs to, which is the new
  // one when the pixel is its own sof
  assign cal_error_bank = frame_alloc ? next_bank_q : frame_bank;

  pxt_frame_store_writer u_writer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ingest_store_wr_valid(ingest_store_wr_valid),
      .ingest_store_wr      (ingest_store_wr),
      .alloc_free           (store_ingest_bank_free),
      .alloc_bank           (next_bank_q),
      .frame_abort          (frame_abort),
      .frame_alloc          (frame_alloc),
      .frame_bank           (frame_bank),
      .write_next_valid     (write_next_valid),
      .write_valid          (write_valid),
      .write_bank           (write_bank),
      .write_addr           (write_addr),
      .write_data           (write_data),
      .write_row_done       (write_row_done),
      .write_frame_done     (write_frame_done),
      .write_row            (write_row)
  );

  // Update the bank state
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_state
    logic alloc;
    logic abort;
    logic written;
    logic det_release;
    logic match_release;
    logic state_release;
    logic det_done;
    logic match_done;
    logic state_done;
    logic free;
    logic cal_error;

    assign alloc         = frame_alloc && next_bank_q == BankW'(bank);
    assign abort         = frame_abort && frame_bank == BankW'(bank);
    assign written       = write_valid && write_bank == BankW'(bank);
    assign det_release   = det_store_release && det_store_release_bank == BankW'(bank);
    assign match_release = match_store_release && match_store_release_bank == BankW'(bank);
    assign state_release = state_store_release && state_store_release_bank == BankW'(bank);
    assign det_done      = det_released_q[bank] || det_release;
    assign match_done    = match_released_q[bank] || match_release;
    assign state_done    = state_released_q[bank] || state_release;
    assign free          = busy_q[bank] && det_done && match_done && state_done;
    assign cal_error     = ingest_store_cal_error && cal_error_bank == BankW'(bank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[bank]           <= 1'b0;
        complete_q[bank]       <= 1'b0;
        aborted_q[bank]        <= 1'b0;
        cal_error_q[bank]      <= 1'b0;
        rows_q[bank]           <= '0;
        det_released_q[bank]   <= 1'b0;
        match_released_q[bank] <= 1'b0;
        state_released_q[bank] <= 1'b0;
      end else if (free) begin
        busy_q[bank]           <= 1'b0;
        complete_q[bank]       <= 1'b0;
        aborted_q[bank]        <= 1'b0;
        cal_error_q[bank]      <= 1'b0;
        rows_q[bank]           <= '0;
        det_released_q[bank]   <= 1'b0;
        match_released_q[bank] <= 1'b0;
        state_released_q[bank] <= 1'b0;
      end else begin
        if (alloc) begin
          busy_q[bank] <= 1'b1;
        end
        if (abort || (written && write_frame_done)) begin
          complete_q[bank] <= 1'b1;
        end
        if (abort) begin
          aborted_q[bank] <= 1'b1;
        end
        if (cal_error) begin
          cal_error_q[bank] <= 1'b1;
        end
        if (written && write_row_done) begin
          rows_q[bank] <= HeightW'(write_row) + HeightW'(1);
        end
        if (busy_q[bank] && det_release) begin
          det_released_q[bank] <= 1'b1;
        end
        if (busy_q[bank] && match_release) begin
          match_released_q[bank] <= 1'b1;
        end
        if (busy_q[bank] && state_release) begin
          state_released_q[bank] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        width_q[bank]  <= '0;
        height_q[bank] <= '0;
      end else if (alloc) begin
        width_q[bank]  <= ingest_store_width;
        height_q[bank] <= ingest_store_height;
      end
    end

    always_comb begin
      bank_state[bank]           = '0;
      bank_state[bank].busy      = busy_q[bank];
      bank_state[bank].complete  = complete_q[bank];
      bank_state[bank].aborted   = aborted_q[bank];
      bank_state[bank].cal_error = cal_error_q[bank];
      bank_state[bank].rows      = rows_q[bank];
    end
  end

  assign store_all_bank_state = bank_state;

  // Detector port
  pxt_frame_store_port u_det_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (det_store_req_valid),
      .req_ready          (det_store_req_ready),
      .req                (det_store_req),
      .resp_valid         (store_det_resp_valid),
      .resp               (store_det_resp),
      .bank_state         (bank_state),
      .bank_width         (width_q),
      .bank_height        (height_q),
      .write_next_valid   (write_next_valid),
      .write_next_bank    (frame_bank),
      .other_claim        ('0),
      .claim_valid        (det_claim_valid),
      .claim_bank         (det_claim_bank),
      .read_valid_s1      (det_read_valid_s1),
      .read_bank_s1       (det_read_bank_s1),
      .read_row_s1        (det_read_row_s1),
      .read_column_s1     (det_read_column_s1),
      .read_column_next_s1(det_read_column_next_s1),
      .read_shift_s1      (det_read_shift_s1),
      .bank_words         (bank_words_s3)
  );

  // Matcher port, behind the detector
  pxt_frame_store_port u_match_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (match_store_req_valid),
      .req_ready          (match_store_req_ready),
      .req                (match_store_req),
      .resp_valid         (store_match_resp_valid),
      .resp               (store_match_resp),
      .bank_state         (bank_state),
      .bank_width         (width_q),
      .bank_height        (height_q),
      .write_next_valid   (write_next_valid),
      .write_next_bank    (frame_bank),
      .other_claim        (det_claim),
      .claim_valid        (match_claim_valid),
      .claim_bank         (match_claim_bank),
      .read_valid_s1      (match_read_valid_s1),
      .read_bank_s1       (match_read_bank_s1),
      .read_row_s1        (match_read_row_s1),
      .read_column_s1     (match_read_column_s1),
      .read_column_next_s1(match_read_column_next_s1),
      .read_shift_s1      (match_read_shift_s1),
      .bank_words         (bank_words_s3)
  );

  // Banks taken by the readers ahead of the state port
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_claim
    assign det_claim[bank]   = det_claim_valid && det_claim_bank == BankW'(bank);
    assign match_claim[bank] = match_claim_valid && match_claim_bank == BankW'(bank);
  end

  // State port, behind the detector and the matcher
  pxt_frame_store_port u_state_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (state_store_req_valid),
      .req_ready          (state_store_req_ready),
      .req                (state_store_req),
      .resp_valid         (store_state_resp_valid),
      .resp               (store_state_resp),
      .bank_state         (bank_state),
      .bank_width         (width_q),
      .bank_height        (height_q),
      .write_next_valid   (write_next_valid),
      .write_next_bank    (frame_bank),
      .other_claim        (det_claim | match_claim),
      .claim_valid        (state_claim_valid),
      .claim_bank         (state_claim_bank),
      .read_valid_s1      (state_read_valid_s1),
      .read_bank_s1       (state_read_bank_s1),
      .read_row_s1        (state_read_row_s1),
      .read_column_s1     (state_read_column_s1),
      .read_column_next_s1(state_read_column_next_s1),
      .read_shift_s1      (state_read_shift_s1),
      .bank_words         (bank_words_s3)
  );

  // Macros left of the start word read the next segment column
  assign det_wrap   = ~({SegWords{1'b1}} << det_read_shift_s1);
  assign match_wrap = ~({SegWords{1'b1}} << match_read_shift_s1);
  assign state_wrap = ~({SegWords{1'b1}} << state_read_shift_s1);

  // Macros, one write or one read per bank and cycle
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic write_here;
    logic det_here;
    logic match_here;
    logic state_here;

    assign write_here = write_valid && write_bank == BankW'(bank);
    assign det_here = det_read_valid_s1 && det_read_bank_s1 == BankW'(bank);
    assign match_here = match_read_valid_s1 && match_read_bank_s1 == BankW'(bank);
    assign state_here = state_read_valid_s1 && state_read_bank_s1 == BankW'(bank);
    assign bank_read_s1[bank] = !write_here && (det_here || match_here || state_here);

    for (genvar macro = 0; macro < SegWords; macro++) begin : g_macro
      logic                ram_en;
      logic [RamAddrW-1:0] ram_addr;

      assign ram_en = write_here || det_here || match_here || state_here;

      always_comb begin
        if (write_here) begin
          ram_addr = write_addr;
        end else if (det_here) begin
          ram_addr = {
            det_read_row_s1, det_wrap[macro] ? det_read_column_next_s1 : det_read_column_s1
          };
        end else if (match_here) begin
          ram_addr = {
            match_read_row_s1, match_wrap[macro] ? match_read_column_next_s1 : match_read_column_s1
          };
        end else begin
          ram_addr = {
            state_read_row_s1, state_wrap[macro] ? state_read_column_next_s1 : state_read_column_s1
          };
        end
      end

      pxt_ram_sp #(
          .Depth(RamDepth),
          .Width(WordW)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (write_here),
          .addr (ram_addr),
          .wdata(write_data[macro]),
          .rdata(bank_rdata[bank][macro])
      );
    end
  end

  // Register the macro outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_read_s2 <= '0;
    end else begin
      bank_read_s2 <= bank_read_s1;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_rdata
    always_ff @(posedge clk) begin
      if (bank_read_s2[bank]) begin
        bank_words_s3[bank] <= bank_rdata[bank];
      end
    end
  end

endmodule
