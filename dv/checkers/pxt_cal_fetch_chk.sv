// Calibration fetch checker

module pxt_cal_fetch_chk
  import pxt_pkg::*;
(
    input logic                clk,
    // The reset is also sampled, to check the read channel is quiet during it
    /* verilator lint_off SYNCASYNCNET */
    input logic                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [AxiAddrW-1:0] m_axi_araddr,
    input logic [ AxiLenW-1:0] m_axi_arlen,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,
    input logic                m_axi_rlast,
    input logic                cal_ingest_valid,
    input logic                ingest_cal_take,
    input logic [         3:0] desc_count,
    input logic [         4:0] list_count,
    input logic [         4:0] list_inflight,
    input logic [         1:0] half_full,
    input logic                half_release,
    input logic                half_release_idx,
    input logic                r_valid,
    input logic                beat_map,
    input logic                beat_list
);

  localparam int unsigned BlockBytes = 128;
  localparam int unsigned BeatBytes = 8;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned ListWords = 16;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned MaxBeats = 16;

  // Read address channel
  // Skip the first clock edge after a random start
  logic edge_seen;

  pxt_first_edge u_first_edge (
      .clk      (clk),
      .edge_seen(edge_seen)
  );

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && edge_seen |-> !m_axi_arvalid && !m_axi_rready)
  else $error("pxt_cal_fetch_chk %m: read channel active in reset");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("pxt_cal_fetch_chk %m: AR changed before arready");

  a_ar_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_araddr[2:0] == '0 &&
      32'(m_axi_araddr[6:0]) + (32'(m_axi_arlen) + 1) * BeatBytes <= BlockBytes)
  else
    $error(
        "pxt_cal_fetch_chk %m: burst at %h of %0d beats crosses 128 bytes",
        m_axi_araddr,
        m_axi_arlen + 1
    );

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= 4'(MaxOutstanding))
  else $error("pxt_cal_fetch_chk %m: more than %0d reads outstanding", MaxOutstanding);

  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_axi_arvalid, m_axi_rready}))
  else $error("pxt_cal_fetch_chk %m: X on a read channel control");

  // List buffer never overfills
  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(list_count) + 32'(list_inflight) <= ListWords)
  else $error("pxt_cal_fetch_chk %m: list buffer promised beyond its size");

  // Ingest takes only what is there, and only full buffers are released
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_cal_take |-> cal_ingest_valid)
  else $error("pxt_cal_fetch_chk %m: calibration taken while none is there");

  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n) half_release |-> half_full[half_release_idx])
  else $error("pxt_cal_fetch_chk %m: row buffer released before it was full");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cal_ingest_valid))
  else $error("pxt_cal_fetch_chk %m: X on the calibration valid");

  // Formal properties. A beat that no accepted burst owes, which the tests
  // send on purpose, also while the first burst waits for arready, is
  // accepted on the port and must be dropped.
  logic       reset_seen_q;
  logic [4:0] open_q;
  logic       beat_open_q;

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      beat_open_q <= 1'b0;
    end else begin
      open_q <= open_q + 5'(m_axi_arvalid && m_axi_arready) -
          5'(m_axi_rvalid && m_axi_rready && m_axi_rlast && open_q != '0);
      beat_open_q <= m_axi_rvalid && m_axi_rready && open_q != '0;
    end
  end

  a_burst_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_arlen) < MaxBeats)
  else $error("pxt_cal_fetch_chk %m: burst of %0d beats", m_axi_arlen + 1);

  a_burst_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_araddr[11:0]) + (32'(m_axi_arlen) + 1) * BeatBytes <= PageBytes)
  else $error("pxt_cal_fetch_chk %m: burst at %h crosses 4 KB", m_axi_araddr);

  a_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(open_q) <= MaxOutstanding)
  else $error("pxt_cal_fetch_chk %m: %0d reads outstanding", open_q);

  a_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && beat_open_q |-> desc_count != '0)
  else $error("pxt_cal_fetch_chk %m: beat of an outstanding read with no descriptor");

  a_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> beat_open_q)
  else $error("pxt_cal_fetch_chk %m: read beat taken with no accepted burst owing it");

  a_beat_used :
  assert property (@(posedge clk) disable iff (!rst_n) beat_map || beat_list |-> beat_open_q)
  else $error("pxt_cal_fetch_chk %m: read data used with no read outstanding");

  a_reset_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen_q |-> !m_axi_arvalid && !m_axi_rready)
  else $error("pxt_cal_fetch_chk %m: read issued or accepted in the cycle after reset");

endmodule
