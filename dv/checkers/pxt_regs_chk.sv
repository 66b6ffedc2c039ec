// Register file checker

module pxt_regs_chk
  import pxt_pkg::*;
#(
    parameter int unsigned StateW = 1,
    parameter int unsigned ActiveW = 1,
    parameter int unsigned NumCounters = 22
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            access,
    input logic                                            pslverr,
    input logic                                            pwrite,
    input logic                                            ingest_regs_capture,
    input logic                                            regs_ingest_commit_pending,
    input logic                                            tmpl_set,
    input logic                                            regs_result_ring_clear,
    input logic          [     StateW-1:0]                 writable_state,
    input logic          [    ActiveW-1:0]                 active_state,
    input logic          [NumCounters-1:0][    CountW-1:0] counters_value,
    input logic          [     NumIrq-1:0]                 irq_status,
    input logic          [     NumIrq-1:0]                 irq_enable,
    input logic                                            irq,
    input logic                                            regs_match_tmpl_valid,
    input logic                                            match_regs_tmpl_ready,
    input pxt_tmpl_req_t                                   regs_match_tmpl_req,
    input logic                                            match_regs_tmpl_rvalid,
    input logic                                            tmpl_wait,
    input logic                                            ingest_regs_frame_start,
    input logic                                            ingest_regs_frame_set,
    input logic                                            match_regs_frame_done,
    input logic                                            match_regs_frame_set,
    input logic          [            1:0][           3:0] in_flight,
    input logic          [ MaxSpecies-1:0][ ApertureW-1:0] state_aperture,
    input logic          [ MaxSpecies-1:0][StateBandW-1:0] state_band_low,
    input logic          [ MaxSpecies-1:0][StateBandW-1:0] state_band_high,
    input logic                                            regs_state_level_req,
    input logic          [    IonIdxW+1:0]                 regs_state_level_addr,
    input logic                                            state_regs_level_ack,
    input logic                                            level_wait,
    input logic          [MotionRoundsW-1:0]               motion_rounds,
    input pxt_mode_e                                       shadow_mode,
    input pxt_mode_e                                       active_mode,
    input logic          [      IonCntW-1:0]               rot_min_tracks,
    input logic          [    RotCoastW-1:0]               rot_coast
);

  // A refused write changes nothing
  a_refused_write :
  assert property (@(posedge clk) disable iff (!rst_n) access && pwrite && pslverr |=> $stable(
      writable_state
  ))
  else $error("pxt_regs_chk %m: refused write changed a register");

  // Commit capture
  a_active_at_capture :
  assert property (@(posedge clk) disable iff (!rst_n) !ingest_regs_capture |=> $stable(
      active_state
  ))
  else $error("pxt_regs_chk %m: active set changed without a capture");

  a_tmpl_flip :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_regs_capture |=> tmpl_set != $past(
      tmpl_set
  ))
  else $error("pxt_regs_chk %m: template set did not flip at a capture");

  a_pending_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingest_commit_pending && !ingest_regs_capture |=> regs_ingest_commit_pending)
  else $error("pxt_regs_chk %m: commit left pending state without a capture");

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_result_ring_clear |=> !regs_result_ring_clear)
  else $error("pxt_regs_chk %m: ring clear longer than one cycle");

  // Counters step by one and wrap
  for (genvar c = 0; c < NumCounters; c++) begin : g_count
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> counters_value[c] == $past(
        counters_value[c]
    ) || counters_value[c] == $past(
        counters_value[c]
    ) + 1'b1)
    else $error("pxt_regs_chk %m: counter %0d jumped", c);
  end

  // Template table port: one request at a time, held until taken
  a_tmpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_match_tmpl_valid && !match_regs_tmpl_ready |=>
      regs_match_tmpl_valid && $stable(
      regs_match_tmpl_req
  ))
  else $error("pxt_regs_chk %m: template request changed before ready");

  a_tmpl_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_match_tmpl_valid && tmpl_wait))
  else $error("pxt_regs_chk %m: template request while a read waits");

  a_tmpl_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) match_regs_tmpl_rvalid |-> tmpl_wait)
  else $error("pxt_regs_chk %m: template read data with no read waiting");

  a_tmpl_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_match_tmpl_valid |-> regs_match_tmpl_req.row < TmplRowW'(MaxTmplSize) &&
      regs_match_tmpl_req.col < TmplRowW'(MaxTmplSize))
  else $error("pxt_regs_chk %m: template request outside the 9 x 9 table");

  // Level window: a request held until its ack, and an ack only for a request
  a_level_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_state_level_req && !state_regs_level_ack |=>
      regs_state_level_req && $stable(
      regs_state_level_addr
  ))
  else $error("pxt_regs_chk %m: level request changed before its ack");

  a_level_ack :
  assert property (@(posedge clk) disable iff (!rst_n) state_regs_level_ack |-> regs_state_level_req)
  else $error("pxt_regs_chk %m: level ack with no request");

  a_level_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_state_level_req && state_regs_level_ack |=> !regs_state_level_req)
  else $error("pxt_regs_chk %m: level request still raised after its ack");

  a_level_wait :
  assert property (@(posedge clk) disable iff (!rst_n) regs_state_level_req |-> level_wait)
  else $error("pxt_regs_chk %m: level request outside a level read");

  // Frames in flight per template set never wrap
  for (genvar t = 0; t < 2; t++) begin : g_set
    a_in_flight_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        match_regs_frame_done && match_regs_frame_set == 1'(t) &&
        !(ingest_regs_frame_start && ingest_regs_frame_set == 1'(t)) |-> in_flight[t] != '0)
    else $error("pxt_regs_chk %m: frame done of set %0d with no frame in flight", t);

    a_in_flight_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingest_regs_frame_start && ingest_regs_frame_set == 1'(t) |-> in_flight[t] != '1)
    else $error("pxt_regs_chk %m: too many frames in flight on set %0d", t);
  end

  // Discriminator fields hold only values the register takes
  for (genvar s = 0; s < MaxSpecies; s++) begin : g_state
    a_state_aperture_odd :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_aperture[s][0] && 32'(state_aperture[s]) <= MaxAperture)
    else $error("pxt_regs_chk %m: aperture %0d of species %0d", state_aperture[s], s);

    a_state_band_order :
    assert property (@(posedge clk) disable iff (!rst_n) state_band_low[s] <= state_band_high[s])
    else $error("pxt_regs_chk %m: band of species %0d has LO above HI", s);
  end

  // Width rounds hold only a value the register takes
  a_motion_rounds :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(motion_rounds) <= MaxMotionRounds)
  else $error("pxt_regs_chk %m: %0d width rounds", motion_rounds);

  // Mode and rotating-mode limits hold only values the registers take
  a_mode_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_mode inside {ModeLinear, Mode2d, ModeRotate} &&
      active_mode inside {ModeLinear, Mode2d, ModeRotate})
  else $error("pxt_regs_chk %m: mode %0d shadow, %0d active", shadow_mode, active_mode);

  a_rot_min_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_min_tracks != '0 && 32'(rot_min_tracks) <= MaxIons)
  else $error("pxt_regs_chk %m: ROT_MIN %0d", rot_min_tracks);

  a_rot_coast_range :
  assert property (@(posedge clk) disable iff (!rst_n) rot_coast != '0)
  else $error("pxt_regs_chk %m: ROT_COAST 0");

  // Interrupt follows status and enable
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("pxt_regs_chk %m: irq does not match status and enable");

  // Skip the first clock edge after a random start
  logic edge_seen;

  pxt_first_edge u_first_edge (
      .clk      (clk),
      .edge_seen(edge_seen)
  );

  a_irq_reset :
  assert property (@(posedge clk) !rst_n && edge_seen |-> !irq)
  else $error("pxt_regs_chk %m: irq high in reset");

endmodule
