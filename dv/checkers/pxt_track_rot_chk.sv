// Bound checker for the rotating-mode arithmetic units

module pxt_track_rot_chk #(
    // "run": start, busy and done of one run at a time; "stream": a fixed
    // latency from start to done; "sums": terms in flight and the sums
    parameter string       Kind    = "run",
    parameter int unsigned ResultW = 1,
    // Most cycles from start to done, the latency, or the terms' stages
    parameter int unsigned Cycles  = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               busy,
    input logic               done,
    input logic               clear,
    input logic [ResultW-1:0] result
);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, busy, done, clear}))
  else $error("pxt_track_rot_chk %m: X on start, busy, done or clear");

  if (Kind == "run") begin : g_run
    a_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
    else $error("pxt_track_rot_chk %m: start while busy");

    a_start_busy :
    assert property (@(posedge clk) disable iff (!rst_n) start |=> busy)
    else $error("pxt_track_rot_chk %m: not busy after start");

    a_run_ends :
    assert property (@(posedge clk) disable iff (!rst_n) start |-> ##[1:Cycles] done)
    else $error("pxt_track_rot_chk %m: no done within %0d cycles of start", Cycles);

    a_done_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
    else $error("pxt_track_rot_chk %m: done longer than one cycle");

    a_done_ends_run :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && $past(busy))
    else $error("pxt_track_rot_chk %m: done outside the end of a run");

    a_result_known :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown(result))
    else $error("pxt_track_rot_chk %m: X on a result at done");

    a_result_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !done |=> done || $stable(result))
    else $error("pxt_track_rot_chk %m: result changed without done");
  end

  if (Kind == "stream") begin : g_stream
    // Starts of the last Cycles cycles, none before reset
    logic [Cycles-1:0] delay_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        delay_q <= '0;
      end else begin
        delay_q <= {delay_q[Cycles-2:0], start};
      end
    end

    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n) done == delay_q[Cycles-1])
    else $error("pxt_track_rot_chk %m: out valid not %0d cycles after in valid", Cycles);

    a_result_known :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown(result))
    else $error("pxt_track_rot_chk %m: X on an output with valid");
  end

  if (Kind == "sums") begin : g_sums
    // Terms taken in the last Cycles cycles, since the last clear
    logic [Cycles-1:0] flight_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flight_q <= '0;
      end else if (clear) begin
        flight_q <= Cycles'(start);
      end else begin
        flight_q <= {flight_q[Cycles-2:0], start};
      end
    end

    a_busy_flight :
    assert property (@(posedge clk) disable iff (!rst_n) busy == (|flight_q))
    else $error("pxt_track_rot_chk %m: busy does not follow the terms in flight");

    a_sums_final :
    assert property (@(posedge clk) disable iff (!rst_n) !busy && !start && !clear |=> $stable(
        result
    ))
    else $error("pxt_track_rot_chk %m: sums moved with no term in flight");

    a_clear_zero :
    assert property (@(posedge clk) disable iff (!rst_n) clear |=> result == '0)
    else $error("pxt_track_rot_chk %m: sums not zero after a clear");

    a_sums_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(result))
    else $error("pxt_track_rot_chk %m: X on the sums");
  end

endmodule
