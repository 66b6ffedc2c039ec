// Detector frame control

module pxt_det_frame_ctrl
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ingest_det_ctx_valid,
    output logic                           ingest_det_ctx_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Shared structs, of which the detector reads a few fields
    input  pxt_frame_ctx_t                 ingest_det_ctx,
    input  pxt_live_t                      regs_det_live,
    input  pxt_bank_state_t [NumBanks-1:0] store_det_bank_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           store_det_resp_valid,
    input  logic                           store_det_resp_aborted,
    output logic                           det_store_release,
    output logic            [   BankW-1:0] det_store_release_bank,
    output pxt_det_params_t                ctrl_all_params,
    output logic            [   BankW-1:0] ctrl_seq_bank,
    output logic                           ctrl_seq_start,
    output logic                           ctrl_all_clear,
    input  logic                           seq_ctrl_reads_done,
    input  logic                           seq_ctrl_drained,
    input  logic                           nms_ctrl_done,
    output logic                           ctrl_cand_start,
    output logic                           ctrl_cand_abort,
    output logic                           ctrl_cand_done,
    output logic                           ctrl_cand_cal_error,
    input  logic                           cand_ctrl_slot_free
);

  typedef enum logic [1:0] {
    CtrlIdle   = 2'd0,
    CtrlLaunch = 2'd1,
    CtrlRun    = 2'd2,
    CtrlDrain  = 2'd3
  } ctrl_state_e;

  ctrl_state_e               state_q;
  logic                      alive_q;
  logic                      released_q;
  logic                      nms_done_q;
  logic                      cal_error_q;
  logic        [RadiusW-1:0] radius;
  logic                      take_ctx;
  logic                      abort_now;
  logic                      release_now;
  logic                      bank_aborted;
  logic                      bank_cal_error;
  logic                      bank_complete;

  assign radius = box_radius(regs_det_live.box_width);
  assign bank_aborted = store_det_bank_state[ctrl_seq_bank].aborted;
  assign bank_cal_error = store_det_bank_state[ctrl_seq_bank].cal_error;
  assign bank_complete = store_det_bank_state[ctrl_seq_bank].complete;

  // Nothing is taken until the first clock after reset
  assign ingest_det_ctx_ready = alive_q && (state_q == CtrlIdle) && cand_ctrl_slot_free;
  assign take_ctx = ingest_det_ctx_ready && ingest_det_ctx_valid;

  assign abort_now = !released_q && (bank_aborted ||
      (store_det_resp_valid && store_det_resp_aborted));
  // Release only a complete bank, as the frame store requires
  assign release_now = ((state_q == CtrlRun) && !abort_now && !released_q && seq_ctrl_reads_done &&
                        bank_complete) ||
      ((state_q == CtrlDrain) && seq_ctrl_drained);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Sample the frame's parameters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_all_params <= '0;
      ctrl_seq_bank   <= '0;
    end else if (take_ctx) begin
      ctrl_all_params.width     <= ingest_det_ctx.cfg.win_width;
      ctrl_all_params.height    <= ingest_det_ctx.cfg.win_height;
      ctrl_all_params.radius    <= radius;
      ctrl_all_params.recip     <= box_recip(radius);
      ctrl_all_params.tap       <= regs_det_live.gauss_tap;
      ctrl_all_params.threshold <= regs_det_live.det_threshold;
      ctrl_seq_bank             <= ingest_det_ctx.bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= CtrlIdle;
      released_q  <= 1'b0;
      nms_done_q  <= 1'b0;
      cal_error_q <= 1'b0;
    end else begin
      case (state_q)
        CtrlIdle: begin
          if (take_ctx) begin
            state_q     <= CtrlLaunch;
            released_q  <= 1'b0;
            nms_done_q  <= 1'b0;
            cal_error_q <= 1'b0;
          end
        end
        CtrlLaunch: begin
          state_q <= CtrlRun;
        end
        CtrlRun: begin
          if (abort_now) begin
            state_q <= CtrlDrain;
          end else if ((nms_done_q || nms_ctrl_done) && (released_q || release_now)) begin
            state_q <= CtrlIdle;
          end
          if (nms_ctrl_done) begin
            nms_done_q <= 1'b1;
          end
        end
        default: begin
          if (seq_ctrl_drained) begin
            state_q <= CtrlIdle;
          end
        end
      endcase
      if (!released_q && (state_q != CtrlIdle)) begin
        cal_error_q <= cal_error_q || bank_cal_error;
      end
      if (release_now) begin
        released_q <= 1'b1;
      end
    end
  end

  // Pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_seq_start         <= 1'b0;
      ctrl_all_clear         <= 1'b0;
      ctrl_cand_abort        <= 1'b0;
      det_store_release      <= 1'b0;
      det_store_release_bank <= '0;
    end else begin
      ctrl_seq_start    <= take_ctx;
      ctrl_all_clear    <= take_ctx || ((state_q == CtrlRun) && abort_now);
      ctrl_cand_abort   <= (state_q == CtrlRun) && abort_now;
      det_store_release <= release_now;
      if (release_now) begin
        det_store_release_bank <= ctrl_seq_bank;
      end
    end
  end

  // The frame ends once its reads are answered and its last pair has left the filter
  assign ctrl_cand_start = take_ctx;
  assign ctrl_cand_done = ((state_q == CtrlRun) && !abort_now && (nms_done_q || nms_ctrl_done) &&
                           (released_q || release_now)) ||
      ((state_q == CtrlDrain) && seq_ctrl_drained);
  assign ctrl_cand_cal_error = cal_error_q || bank_cal_error;

endmodule
