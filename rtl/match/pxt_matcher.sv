// Template matcher

module pxt_matcher
  import pxt_pkg::*;
  import pxt_match_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            det_match_valid,
    output logic                            det_match_ready,
    input  pxt_cand_beat_t                  det_match_beat,
    output logic                            match_store_req_valid,
    input  logic                            match_store_req_ready,
    output pxt_seg_req_t                    match_store_req,
    input  logic                            store_match_resp_valid,
    input  pxt_seg_resp_t                   store_match_resp,
    output logic                            match_store_release,
    output logic            [    BankW-1:0] match_store_release_bank,
    input  pxt_bank_state_t [ NumBanks-1:0] store_match_bank_state,
    input  pxt_live_t                       regs_match_live,
    input  logic                            regs_match_tmpl_valid,
    output logic                            match_regs_tmpl_ready,
    input  pxt_tmpl_req_t                   regs_match_tmpl_req,
    output logic                            match_regs_tmpl_rvalid,
    output logic            [TmplCoefW-1:0] match_regs_tmpl_rdata,
    output logic                            match_regs_frame_done,
    output logic                            match_regs_frame_set,
    output logic                            match_fit_valid,
    input  logic                            match_fit_ready,
    output pxt_fit_beat_t                   match_fit_beat
);

  logic                              frame_start;
  pxt_frame_ctx_t                    frame_ctx;
  pxt_frame_ctx_t                    frame_eof_ctx;
  logic            [     ScoreW-1:0] frame_threshold;
  logic                              frame_abort;
  logic                              frame_end;
  logic                              frame_done;
  logic            [       SeqW-1:0] start_count;
  logic            [       SeqW-1:0] loaded_count;
  logic            [       SeqW-1:0] out_count;
  pxt_match_rec_t  [   NumSlots-1:0] records;
  logic                              win_wr_en;
  logic            [   WinAddrW-1:0] win_wr_addr;
  pxt_match_row_t                    win_wr_data;

  // Frame geometry from the context, never from live registers
  pxt_match_geom_t [ MaxSpecies-1:0] geom;
  logic            [SpeciesCntW-1:0] species_count;

  always_comb begin
    for (int unsigned s = 0; s < MaxSpecies; s++) begin
      geom[s] = match_geom(frame_ctx.cfg.tmpl_size[s]);
    end
    if (frame_ctx.cfg.species_count == '0) begin
      species_count = SpeciesCntW'(1);
    end else if (frame_ctx.cfg.species_count > SpeciesCntW'(MaxSpecies)) begin
      species_count = SpeciesCntW'(MaxSpecies);
    end else begin
      species_count = frame_ctx.cfg.species_count;
    end
  end

  pxt_match_load u_load (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .det_match_valid         (det_match_valid),
      .det_match_ready         (det_match_ready),
      .det_match_beat          (det_match_beat),
      .match_store_req_valid   (match_store_req_valid),
      .match_store_req_ready   (match_store_req_ready),
      .match_store_req         (match_store_req),
      .store_match_resp_valid  (store_match_resp_valid),
      .store_match_resp        (store_match_resp),
      .match_store_release     (match_store_release),
      .match_store_release_bank(match_store_release_bank),
      .store_match_bank_state  (store_match_bank_state),
      .regs_match_live         (regs_match_live),
      .frame_start             (frame_start),
      .frame_ctx               (frame_ctx),
      .frame_eof_ctx           (frame_eof_ctx),
      .frame_threshold         (frame_threshold),
      .frame_abort             (frame_abort),
      .frame_end               (frame_end),
      .frame_done              (frame_done),
      .start_count             (start_count),
      .loaded_count            (loaded_count),
      .out_count               (out_count),
      .records                 (records),
      .win_wr_en               (win_wr_en),
      .win_wr_addr             (win_wr_addr),
      .win_wr_data             (win_wr_data)
  );

  logic                               mac_tmpl_rd_en;
  logic                               mac_tmpl_set;
  logic [SpeciesW-1:0]                mac_tmpl_species;
  logic [TmplRowW-1:0]                mac_tmpl_row;
  logic [ NumTaps-1:0][TmplCoefW-1:0] tmpl_mac_row;
  logic                               tmpl_mac_hold;

  pxt_match_tmpl u_tmpl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_match_tmpl_valid (regs_match_tmpl_valid),
      .match_regs_tmpl_ready (match_regs_tmpl_ready),
      .regs_match_tmpl_req   (regs_match_tmpl_req),
      .match_regs_tmpl_rvalid(match_regs_tmpl_rvalid),
      .match_regs_tmpl_rdata (match_regs_tmpl_rdata),
      .mac_tmpl_rd_en        (mac_tmpl_rd_en),
      .mac_tmpl_set          (mac_tmpl_set),
      .mac_tmpl_species      (mac_tmpl_species),
      .mac_tmpl_row          (mac_tmpl_row),
      .tmpl_mac_row          (tmpl_mac_row),
      .tmpl_mac_hold         (tmpl_mac_hold)
  );

  logic            place_valid;
  pxt_match_tag_t  place_tag;
  pxt_match_sums_t place_sums;

  pxt_match_mac u_mac (
      .clk             (clk),
      .rst_n           (rst_n),
      .species_count   (species_count),
      .geom            (geom),
      .tmpl_set        (frame_ctx.cfg.tmpl_set),
      .start_count     (start_count),
      .loaded_count    (loaded_count),
      .tmpl_mac_hold   (tmpl_mac_hold),
      .win_wr_en       (win_wr_en),
      .win_wr_addr     (win_wr_addr),
      .win_wr_data     (win_wr_data),
      .mac_tmpl_rd_en  (mac_tmpl_rd_en),
      .mac_tmpl_set    (mac_tmpl_set),
      .mac_tmpl_species(mac_tmpl_species),
      .mac_tmpl_row    (mac_tmpl_row),
      .tmpl_mac_row    (tmpl_mac_row),
      .place_valid     (place_valid),
      .place_tag       (place_tag),
      .place_sums      (place_sums)
  );

  logic                        score_valid;
  pxt_match_tag_t              score_tag;
  logic signed    [ScoreW-1:0] score;

  pxt_match_norm u_norm (
      .clk        (clk),
      .rst_n      (rst_n),
      .place_valid(place_valid),
      .place_tag  (place_tag),
      .place_sums (place_sums),
      .score_valid(score_valid),
      .score_tag  (score_tag),
      .score      (score)
  );

  logic              result_valid;
  pxt_match_result_t result;

  pxt_match_select u_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .score_valid  (score_valid),
      .score_tag    (score_tag),
      .score        (score),
      .records      (records),
      .species_count(species_count),
      .threshold    (frame_threshold),
      .result_valid (result_valid),
      .result       (result)
  );

  pxt_match_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .frame_ctx      (frame_ctx),
      .frame_eof_ctx  (frame_eof_ctx),
      .frame_abort    (frame_abort),
      .frame_end      (frame_end),
      .frame_done     (frame_done),
      .geom           (geom),
      .records        (records),
      .result_valid   (result_valid),
      .result         (result),
      .out_count      (out_count),
      .win_wr_en      (win_wr_en),
      .win_wr_addr    (win_wr_addr),
      .win_wr_data    (win_wr_data),
      .match_fit_valid(match_fit_valid),
      .match_fit_ready(match_fit_ready),
      .match_fit_beat (match_fit_beat)
  );

  // Tell the registers which template set the finished frame used
  assign match_regs_frame_done = frame_done;
  assign match_regs_frame_set  = frame_ctx.cfg.tmpl_set;

endmodule
