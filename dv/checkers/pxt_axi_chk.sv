// AXI4 write channel checker

module pxt_axi_chk #(
    parameter int unsigned AddrW     = 32,
    parameter int unsigned DataW     = 64,
    parameter int unsigned LenW      = 8,
    parameter int unsigned MaxBeats  = 16,
    parameter int unsigned BeatBytes = 8,
    // Bursts waiting to be paired, a power of two so that the pointers wrap
    parameter int unsigned Depth     = 64,
    // The result writer's own order: data only once its address is valid
    parameter bit          DataWithAddress = 1'b0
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
  localparam int unsigned PtrW = $clog2(Depth);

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

  // Bookkeeping. Write data may come before, with or after its address, so
  // the lengths of addresses still owed data and the beat counts of bursts
  // whose data ended before their address wait in two FIFOs. At most one of
  // them holds entries at a time.
  logic [LenW-1:0] aw_lens[Depth];
  logic [PtrW-1:0] aw_rd;
  logic [PtrW-1:0] aw_wr;
  int unsigned     aw_count;
  int unsigned     early_beats[Depth];
  logic [PtrW-1:0] early_rd;
  logic [PtrW-1:0] early_wr;
  int unsigned     early_count;
  int unsigned     w_beat;
  int unsigned     b_owed;

  // Pair each address and each data burst in order
  logic            aw_takes_early;
  logic            aw_for_current;
  logic            w_len_known;
  int unsigned     w_len;
  int unsigned     early_head;
  logic            w_end;
  assign aw_takes_early = aw_fire && early_count != 0;
  assign aw_for_current = aw_fire && early_count == 0 && aw_count == 0;
  assign w_len_known    = aw_count != 0 || aw_for_current;
  assign w_len          = aw_count != 0 ? 32'(aw_lens[aw_rd]) : 32'(awlen);
  assign early_head     = early_beats[early_rd];
  assign w_end          = w_fire && (wlast || (w_len_known && w_beat == w_len));

  // WLAST exactly on the last beat of a burst whose address is known
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && w_len_known |-> wlast == (w_beat == w_len))
  else $error(
      "pxt_axi_chk %m: wlast %b on beat %0d of a burst with awlen %0d",
      $sampled(wlast),
      $sampled(w_beat),
      $sampled(w_len)
  );

  // A burst ahead of its address ends within the longest burst
  a_w_early_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && !w_len_known |-> wlast || w_beat + 1 < MaxBeats)
  else $error("pxt_axi_chk %m: %0d beats ahead of their address without wlast", $sampled(w_beat) + 1);

  // An address that follows its whole burst has the length of that burst
  a_aw_early_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_takes_early |-> early_head == 32'(awlen) + 1)
  else $error(
      "pxt_axi_chk %m: awlen %0d for a burst of %0d beats sent ahead of it",
      $sampled(awlen),
      $sampled(early_head)
  );

  // An address that follows part of its burst is longer than that part
  a_aw_early_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_for_current |-> w_beat <= 32'(awlen))
  else $error("pxt_axi_chk %m: awlen %0d after %0d beats without wlast", $sampled(awlen), $sampled(w_beat));

  // B only after both the address and the last beat of its burst (subordinate)
  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> b_owed != 0)
  else $error("pxt_axi_chk %m: B before the address and the last beat of its burst (subordinate)");

  // Data of a burst only while its address is valid or owed data
  a_w_address_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      DataWithAddress && wvalid |-> aw_count != 0 || (awvalid && early_count == 0))
  else $error("pxt_axi_chk %m: write data offered before the address of its burst is valid");

  // Checker capacity
  a_book_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count < Depth && early_count < Depth)
  else $error("pxt_axi_chk %m: more than %0d bursts waiting to be paired", Depth - 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_rd       <= '0;
      aw_wr       <= '0;
      aw_count    <= 0;
      early_rd    <= '0;
      early_wr    <= '0;
      early_count <= 0;
      w_beat      <= 0;
      b_owed      <= 0;
    end else begin
      // Address: pair it with a burst sent ahead, else wait for its data
      if (aw_fire && !aw_takes_early) begin
        aw_lens[aw_wr] <= awlen;
        aw_wr          <= aw_wr + 1'b1;
      end
      if (aw_takes_early) begin
        early_rd <= early_rd + 1'b1;
      end

      // Data: end the burst on its last beat
      if (w_end) begin
        w_beat <= 0;
        if (w_len_known) begin
          aw_rd <= aw_rd + 1'b1;
        end else begin
          early_beats[early_wr] <= w_beat + 1;
          early_wr              <= early_wr + 1'b1;
        end
      end else if (w_fire) begin
        w_beat <= w_beat + 1;
      end

      aw_count <= aw_count + 32'(aw_fire && !aw_takes_early) - 32'(w_end && w_len_known);
      early_count <= early_count + 32'(w_end && !w_len_known) - 32'(aw_takes_early);
      // Stop at zero, so that a response with none owed does not blind the checks after it
      b_owed <= b_owed + 32'(aw_takes_early) + 32'(w_end && w_len_known) - 32'(b_fire && b_owed != 0);
    end
  end

endmodule
