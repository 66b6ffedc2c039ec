// Fitter window buffer and round table formal properties

module pxt_fitter_prop
  import pxt_pkg::*;
#(
    localparam int unsigned TableAddrW = IonIdxW + 1
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      match_fit_valid,
    input logic                                      match_fit_ready,
    input pxt_beat_e                                 match_fit_kind,
    input logic      [ FrameNumW-1:0]                match_fit_frame,
    input logic                                      fit_track_valid,
    input logic                                      fit_track_ready,
    input pxt_beat_e                                 fit_track_kind,
    input logic      [ FrameNumW-1:0]                fit_track_frame,
    // Window buffer halves
    input logic      [           1:0]                half_empty,
    input logic      [           1:0]                half_filling,
    input logic      [           1:0]                half_full,
    input logic                                      fill_half,
    input logic                                      fit_half,
    input logic      [           1:0]                win_en,
    input logic      [           1:0]                win_we,
    input logic                                      release_half,
    input logic      [           1:0][FrameNumW-1:0] half_eof_frame,
    // Output queue
    input pxt_beat_e [           3:0]                out_kind,
    input logic      [           1:0]                out_rd_ptr,
    input logic      [           1:0]                out_wr_ptr,
    input logic      [           2:0]                out_count,
    input logic                                      out_eof_sent,
    input logic                                      out_sof_sent,
    input logic                                      out_read,
    input logic      [   IonCntW-1:0]                out_next,
    // Engine and round tables
    input logic                                      engine_idle,
    input logic                                      engine_round,
    input logic                                      engine_output,
    input logic      [   IonCntW-1:0]                engine_count,
    input logic      [   IonCntW-1:0]                engine_updates,
    input logic      [   IonCntW-1:0]                round_count,
    input logic      [  FitIterW-1:0]                round,
    input logic      [  FitIterW-1:0]                rounds,
    input logic                                      width,
    input logic                                      round_rd_en,
    input logic      [TableAddrW-1:0]                round_rd_addr,
    input logic                                      round_wr_en,
    input logic                                      upd_valid
);

  // The solver drives the pick
  /* verilator lint_off UNDRIVEN */
  (* anyseq *)
  logic                      pick;
  /* verilator lint_on UNDRIVEN */
  logic                      eof_take;
  logic                      frame_done;
  logic                      take;
  logic [          1:0]      full_count;
  logic [          1:0]      half_full_q;
  logic                      release_q;
  logic                      release_half_q;
  logic                      token_q;
  logic                      token_ahead_q;
  logic                      token_half_q;
  logic [          3:0][1:0] out_offset;
  logic [FrameNumW-1:0]      token_frame_q;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign eof_take   = match_fit_valid && match_fit_ready && match_fit_kind == BeatEof;
  assign frame_done = eof_take && half_filling[fill_half];
  assign take       = frame_done && pick && !token_q;
  assign full_count = 2'(half_full[0]) + 2'(half_full[1]);

  // Place of each output queue entry behind the head
  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      out_offset[i] = 2'(i) - out_rd_ptr;
    end
  end

  // Follow one completed frame from its EOF beat in to its EOF beat out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_full_q    <= '0;
      release_q      <= 1'b0;
      release_half_q <= 1'b0;
      token_q        <= 1'b0;
      token_ahead_q  <= 1'b0;
      token_half_q   <= 1'b0;
      token_frame_q  <= '0;
    end else begin
      half_full_q    <= half_full;
      release_q      <= release_half;
      release_half_q <= fit_half;
      if (take) begin
        token_q       <= 1'b1;
        token_ahead_q <= full_count != '0 && !(release_half && full_count == 2'd1);
        token_half_q  <= fill_half;
        token_frame_q <= match_fit_frame;
      end else if (token_q && release_half) begin
        if (!token_ahead_q) begin
          token_q <= 1'b0;
        end else begin
          token_ahead_q <= 1'b0;
        end
      end
    end
  end

  // Environment: solver results only inside a round, one per ion of the
  // round (the fitter checker holds the RTL to this)
  always_comb begin
    if (rst_n) begin
      assume (!upd_valid || (engine_round && engine_updates < round_count));
    end
  end

  // Reach both halves full, and a frame that waited behind another
  always_comb begin
    if (rst_n) begin
      cover (half_full == 2'b11);
      cover (token_q && token_ahead_q && release_half && fit_track_ready);
      cover (round_rd_en && upd_valid && round == FitIterW'(2));
      cover (round_rd_en && width && engine_round);
    end
  end

  // Lemmas on the followed frame and the round count
  always_comb begin
    if (rst_n) begin
      assert (!token_q || (half_full[token_half_q] && half_eof_frame[token_half_q] == token_frame_q &&
                           (token_ahead_q ? token_half_q != fit_half : token_half_q == fit_half)));
      assert (!engine_output || engine_count == '0 || round == rounds);
      assert (engine_output || (out_count == '0 && !out_read));
      assert (32'(out_count) + 32'(out_read) <= 4);
      assert (out_wr_ptr - out_rd_ptr == out_count[1:0]);
      assert (out_sof_sent || (out_count == '0 && !out_read));
      assert (!out_eof_sent || (out_sof_sent && out_next == engine_count && !out_read));
      assert (out_next <= engine_count);
      for (int unsigned i = 0; i < 4; i++) begin
        assert (!({1'b0, out_offset[i]} < out_count && out_kind[i] == BeatEof) ||
                (engine_output && out_eof_sent && {1'b0, out_offset[i]} + 1'b1 == out_count));
      end
    end
  end

  // Window halves: the engine works on a full half, the input side writes
  // only the half it fills, and a full half is emptied only by its EOF beat
  // leaving, in the order the frames arrived
  always_comb begin
    if (rst_n) begin
      assert (engine_idle || half_full[fit_half]);
      assert (!(half_full[0] && half_full[1]) || fill_half == fit_half);
      assert (!half_full[!fit_half] || half_full[fit_half]);
      assert (half_full[fit_half] || fill_half == fit_half);
      assert (fill_half != fit_half || !half_full[fit_half] || half_full[!fit_half]);
      assert (!half_filling[!fill_half]);
      assert ((half_empty | half_filling | half_full) == 2'b11);
      for (int unsigned h = 0; h < 2; h++) begin
        assert (!(win_en[h] && win_we[h]) || (half_filling[h] && fill_half == 1'(h)));
        assert (!(half_full_q[h] && !half_full[h]) || (release_q && release_half_q == 1'(h)));
      end
      assert (!release_half || (engine_output && half_full[fit_half]));
      assert (!(token_q && release_half && !token_ahead_q) ||
              (fit_track_kind == BeatEof && fit_track_frame == token_frame_q));
      assert (!token_q || full_count > 2'(token_ahead_q));
    end
  end

  // Round tables: a round reads the table of the round before, never the
  // one being written, and the output reads the last round's table. The
  // width rounds read the last position round's table and write none.
  always_comb begin
    if (rst_n) begin
      assert (!(round_rd_en && round_wr_en) || round_rd_addr[TableAddrW-1] != round[0]);
      assert (!round_rd_en || engine_output ||
              round_rd_addr[TableAddrW-1] == (width ? round[0] : !round[0]));
      assert (!width || (round == rounds && !round_wr_en && !engine_idle && !engine_output));
      assert (!(round_rd_en && engine_output) ||
              (round_rd_addr[TableAddrW-1] == round[0] && round == rounds));
    end
  end

endmodule

bind pxt_fitter pxt_fitter_prop u_pxt_fitter_prop (
    .clk(clk),
    .rst_n(rst_n),
    .match_fit_valid(match_fit_valid),
    .match_fit_ready(match_fit_ready),
    .match_fit_kind(match_fit_beat.kind),
    .match_fit_frame(match_fit_beat.ctx.frame_num),
    .fit_track_valid(fit_track_valid),
    .fit_track_ready(fit_track_ready),
    .fit_track_kind(fit_track_beat.kind),
    .fit_track_frame(fit_track_beat.ctx.frame_num),
    .half_empty({half_state_q[1] == HalfEmpty, half_state_q[0] == HalfEmpty}),
    .half_filling({half_state_q[1] == HalfFilling, half_state_q[0] == HalfFilling}),
    .half_full({half_state_q[1] == HalfFull, half_state_q[0] == HalfFull}),
    .fill_half(fill_half_q),
    .fit_half(fit_half_q),
    .win_en(win_en),
    .win_we(win_we),
    .release_half(release_half),
    .out_kind({
      u_output.u_out.g_flops.mem[3][$bits(pxt_pkg::pxt_ion_t)+1-:2],
      u_output.u_out.g_flops.mem[2][$bits(pxt_pkg::pxt_ion_t)+1-:2],
      u_output.u_out.g_flops.mem[1][$bits(pxt_pkg::pxt_ion_t)+1-:2],
      u_output.u_out.g_flops.mem[0][$bits(pxt_pkg::pxt_ion_t)+1-:2]
    }),
    .out_rd_ptr(u_output.u_out.rd_ptr_q),
    .out_wr_ptr(u_output.u_out.wr_ptr_q),
    .out_count(u_output.out_count),
    .out_eof_sent(u_output.out_eof_sent_q),
    .out_sof_sent(u_output.out_sof_sent_q),
    .out_read(u_output.out_rd_q),
    .out_next(u_output.out_next_q),
    .half_eof_frame({ctx_eof_q[1].frame_num, ctx_eof_q[0].frame_num}),
    .engine_idle(state_q == EngIdle),
    .engine_round(state_q == EngRound),
    .engine_output(state_q == EngOutput),
    .engine_count(count_q),
    .engine_updates(updates_q),
    .round_count(round_count),
    .round(round_q),
    .rounds(rounds_q),
    .width(width),
    .round_rd_en(round_rd_en),
    .round_rd_addr(round_rd_addr),
    .round_wr_en(upd_valid && !width),
    .upd_valid(upd_valid)
);
