// State discriminator

module pxt_state
  import pxt_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             ingest_state_ctx_take,
    input  pxt_frame_ctx_t                   ingest_state_ctx,
    input  pxt_live_t                        regs_state_live,
    input  pxt_bank_state_t   [NumBanks-1:0] store_state_bank_state,
    output logic                             state_store_req_valid,
    input  logic                             state_store_req_ready,
    output pxt_seg_req_t                     state_store_req,
    input  logic                             store_state_resp_valid,
    input  pxt_seg_resp_t                    store_state_resp,
    output logic                             state_store_release,
    output logic              [   BankW-1:0] state_store_release_bank,
    input  logic                             track_state_job_valid,
    output logic                             track_state_job_ready,
    input  pxt_state_job_t                   track_state_job,
    input  logic                             track_state_site_valid,
    output logic                             track_state_site_ready,
    input  pxt_state_site_t                  track_state_site,
    input  logic                             track_state_rec_valid,
    output logic                             track_state_rec_ready,
    input  pxt_rec_word_t                    track_state_rec,
    output logic                             state_result_rec_valid,
    input  logic                             state_result_rec_ready,
    output pxt_rec_word_t                    state_result_rec,
    output logic                             state_result_report_valid,
    output pxt_state_report_t                state_result_report
);

  // Banks of the frames taken, oldest first
  logic [1:0]            ctx_valid_q;
  logic [1:0][BankW-1:0] ctx_bank_q;
  logic                  bank_done;

  assign bank_done = ctx_valid_q[0] && (store_state_bank_state[ctx_bank_q[0]].complete ||
      store_state_bank_state[ctx_bank_q[0]].aborted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= '0;
      ctx_bank_q  <= '0;
    end else begin
      if (bank_done) begin
        ctx_valid_q[0] <= ctx_valid_q[1];
        ctx_bank_q[0]  <= ctx_bank_q[1];
        ctx_valid_q[1] <= 1'b0;
      end
      if (ingest_state_ctx_take) begin
        if (bank_done ? !ctx_valid_q[1] : !ctx_valid_q[0]) begin
          ctx_valid_q[0] <= 1'b1;
          ctx_bank_q[0]  <= ingest_state_ctx.bank;
        end else begin
          ctx_valid_q[1] <= 1'b1;
          ctx_bank_q[1]  <= ingest_state_ctx.bank;
        end
      end
    end
  end

  // Release each bank once its marker has passed
  assign state_store_release       = bank_done;
  assign state_store_release_bank  = ctx_bank_q[0];

  // No reads, no reports
  assign state_store_req_valid     = 1'b0;
  assign state_store_req           = '0;
  assign state_result_report_valid = 1'b0;
  assign state_result_report       = '0;
  assign track_state_job_ready     = 1'b1;
  assign track_state_site_ready    = 1'b1;

  // Pass record words unchanged
  assign state_result_rec_valid    = track_state_rec_valid;
  assign state_result_rec          = track_state_rec;
  assign track_state_rec_ready     = state_result_rec_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{regs_state_live, state_store_req_ready, store_state_resp_valid,
      store_state_resp, track_state_job_valid, track_state_job, track_state_site_valid,
      track_state_site, ingest_state_ctx};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
