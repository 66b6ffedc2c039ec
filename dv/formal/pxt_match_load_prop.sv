// Matcher window slot formal properties

module pxt_match_load_prop
  import pxt_pkg::*;
  import pxt_match_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [ SeqW-1:0] start_count,
    input logic [ SeqW-1:0] out_count,
    input logic             match_store_req_valid,
    input logic             match_store_req_ready,
    // Internal state
    input logic [SlotW-1:0] req_slot,
    input logic             load_start
);

  logic [SeqW-1:0] out_count_q;
  logic [SeqW-1:0] held;
  logic            req_take;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count;
    end
  end

  // Windows started and not yet sent to the fitter
  assign held     = start_count - out_count;
  assign req_take = match_store_req_valid && match_store_req_ready;

  // Environment: the MAC array and the output finish started windows in
  // order, one at a time (the matcher checker holds the RTL to this)
  always_comb begin
    if (rst_n) begin
      assume (out_count == out_count_q ||
              (out_count == out_count_q + 1'b1 && start_count != out_count_q));
    end
  end

  // Reach a load that starts beside a held window, and two windows held
  always_comb begin
    if (rst_n) begin
      cover (load_start && held == SeqW'(1));
      cover (held == SeqW'(2));
    end
  end

  // Slot ring: at most four windows held, and every row read is tagged with
  // the slot of the window being loaded, which no earlier window still holds
  always_comb begin
    if (rst_n) begin
      assert (32'(held) <= NumSlots);
      assert (!load_start || 32'(held) < NumSlots);
      assert (!req_take || (32'(held) < NumSlots && req_slot == start_count[SlotW-1:0]));
    end
  end

endmodule

bind pxt_match_load pxt_match_load_prop u_pxt_match_load_prop (
    .clk                  (clk),
    .rst_n                (rst_n),
    .start_count          (start_count),
    .out_count            (out_count),
    .match_store_req_valid(match_store_req_valid),
    .match_store_req_ready(match_store_req_ready),
    .req_slot             (tag_in[TagW-1-:SlotW]),
    .load_start           (load_start)
);
