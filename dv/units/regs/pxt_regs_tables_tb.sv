// Register file testbench with the matcher side open

module pxt_regs_tables_tb
  import pxt_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    input  logic [ ApbAddrW-1:0] paddr,
    input  logic [ ApbDataW-1:0] pwdata,
    input  logic [          3:0] pstrb,
    input  logic [          2:0] pprot,
    output logic [ ApbDataW-1:0] prdata,
    output logic                 pready,
    output logic                 pslverr,
    output logic                 enable,
    output logic                 commit_pending,
    input  logic                 capture,
    output logic                 cfg_tmpl_set,
    output logic                 live_cal_enable,
    output logic [     PixW-1:0] live_cal_offset,
    output logic [    GainW-1:0] live_cal_gain,
    output logic [ AxiAddrW-1:0] cal_offset_base,
    output logic [ AxiAddrW-1:0] cal_gain_base,
    output logic [         15:0] cal_stride,
    output logic [ AxiAddrW-1:0] cal_bad_base,
    output logic [         15:0] cal_bad_count,
    input  logic                 frame_start,
    input  logic                 frame_start_set,
    input  logic                 frame_done,
    input  logic                 frame_done_set,
    output logic                 tmpl_valid,
    input  logic                 tmpl_ready,
    output logic                 tmpl_write,
    output logic                 tmpl_set,
    output logic [ SpeciesW-1:0] tmpl_species,
    output logic [ TmplRowW-1:0] tmpl_row,
    output logic [ TmplRowW-1:0] tmpl_col,
    output logic [TmplCoefW-1:0] tmpl_data,
    input  logic                 tmpl_rvalid,
    input  logic [TmplCoefW-1:0] tmpl_rdata,
    output logic                 irq
);

  pxt_cfg_t cfg;
  pxt_live_t live;
  pxt_tmpl_req_t tmpl_req;

  pxt_regs u_regs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .paddr                     (paddr),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .regs_all_enable           (enable),
      .regs_ingest_cfg           (cfg),
      .regs_ingest_commit_pending(commit_pending),
      .ingest_regs_capture       (capture),
      .ingest_regs_frame_active  (1'b0),
      .ingest_regs_frame_held    (1'b0),
      .ingest_regs_frame_start   (frame_start),
      .ingest_regs_frame_set     (frame_start_set),
      .regs_all_live             (live),
      .regs_cal_offset_base      (cal_offset_base),
      .regs_cal_gain_base        (cal_gain_base),
      .regs_cal_stride           (cal_stride),
      .regs_cal_bad_base         (cal_bad_base),
      .regs_cal_bad_count        (cal_bad_count),
      .regs_match_tmpl_valid     (tmpl_valid),
      .match_regs_tmpl_ready     (tmpl_ready),
      .regs_match_tmpl_req       (tmpl_req),
      .match_regs_tmpl_rvalid    (tmpl_rvalid),
      .match_regs_tmpl_rdata     (tmpl_rdata),
      .match_regs_frame_done     (frame_done),
      .match_regs_frame_set      (frame_done_set),
      .regs_track_gate           (),
      .regs_result_ring_base     (),
      .regs_result_ring_slots    (),
      .regs_result_ring_tail     (),
      .regs_result_ring_clear    (),
      .result_regs_ring_head     ('0),
      .regs_state_level_req      (),
      .regs_state_level_addr     (),
      .state_regs_level_ack      (1'b0),
      .state_regs_level_data     ('0),
      .track_regs_rot_angle      ('0),
      .track_regs_rot_rate       ('0),
      .all_regs_count            ('0),
      .irq                       (irq)
  );

  // Spread the structures
  assign cfg_tmpl_set    = cfg.tmpl_set;
  assign live_cal_enable = live.cal_enable;
  assign live_cal_offset = live.cal_offset;
  assign live_cal_gain   = live.cal_gain;
  assign tmpl_write      = tmpl_req.write;
  assign tmpl_set        = tmpl_req.set;
  assign tmpl_species    = tmpl_req.species;
  assign tmpl_row        = tmpl_req.row;
  assign tmpl_col        = tmpl_req.col;
  assign tmpl_data       = tmpl_req.data;

endmodule
