// AXI4 write channel checker

module pxt_axi_chk #(
    parameter int unsigned AddrW     = 32,
    parameter int unsigned DataW     = 64,
    parameter int unsigned LenW      = 8,
    parameter int unsigned MaxBeats  = 16,
    parameter int unsigned BeatBytes = 8
) (
    input logic             clk,
    // Assertions disable on rst_n and the bookkeeping resets on it
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic             awvalid,
    input logic             awready,
    input logic [AddrW-1:0] awaddr,
    input logic [ LenW-1:0] awlen,
    input logic             wvalid,
    input logic             wready,
    input logic [DataW-1:0] wdata,
    input logic             wlast,
    input logic             bvalid,
    input logic             bready,
    input logic [      1:0] bresp
);

  localparam int unsigned PageBytes = 4096;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  // Hold valid and payload until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ))
  else $error("pxt_axi_chk %m: AW changed before awready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ))
  else $error("pxt_axi_chk %m: W changed before wready");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("pxt_axi_chk %m: B changed before bready (subordinate)");

  // Burst shape
  a_awlen :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> 32'(awlen) < MaxBeats)
  else $error("pxt_axi_chk %m: awlen %0d above %0d beats", awlen, MaxBeats);

  a_aw_align :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> 32'(awaddr) % BeatBytes == 0)
  else $error("pxt_axi_chk %m: awaddr %h not beat aligned", awaddr);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 32'(awaddr) % PageBytes + (32'(awlen) + 1) * BeatBytes <= PageBytes)
  else $error("pxt_axi_chk %m: burst at %h of %0d beats crosses 4 KB", awaddr, awlen + 1);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({awvalid, wvalid, bready}))
  else $error("pxt_axi_chk %m: X on a valid or ready");

  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !$isunknown({awaddr, awlen}))
  else $error("pxt_axi_chk %m: X on AW payload");

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wdata, wlast}))
  else $error("pxt_axi_chk %m: X on W payload");

  // Burst bookkeeping: lengths of accepted addresses, beats of the current burst
  int unsigned aw_count;
  int unsigned w_bursts;
  int unsigned w_beat;
  int unsigned b_count;
  int unsigned aw_len_queue[$];

  // W of a burst only after its address handshake, in an earlier cycle
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> aw_count > w_bursts)
  else $error("pxt_axi_chk %m: W beat before the address of its burst");

  // B only after the last beat of its burst (subordinate)
  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> w_bursts > b_count)
  else $error("pxt_axi_chk %m: B before the last beat of its burst (subordinate)");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_bursts <= 0;
      w_beat   <= 0;
      b_count  <= 0;
      aw_len_queue.delete();
    end else begin
      if (w_fire && aw_len_queue.size() != 0) begin
        if (wlast !== (w_beat == aw_len_queue[0])) begin
          $error("pxt_axi_chk %m: wlast %b on beat %0d of a burst with awlen %0d", wlast, w_beat,
                 aw_len_queue[0]);
        end
        if (w_beat == aw_len_queue[0]) begin
          void'(aw_len_queue.pop_front());
          w_beat   <= 0;
          w_bursts <= w_bursts + 1;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (aw_fire) begin
        aw_len_queue.push_back(32'(awlen));
        aw_count <= aw_count + 1;
      end
      if (b_fire) begin
        b_count <= b_count + 1;
      end
    end
  end

endmodule
