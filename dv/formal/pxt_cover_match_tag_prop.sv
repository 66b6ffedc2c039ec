// Matcher read tag FIFO bound

module pxt_cover_match_tag_prop (
    input logic       clk,
    input logic       rst_n,
    input logic       req_take,
    input logic       store_match_resp_valid,
    input logic       tag_in_ready,
    input logic [3:0] tag_count
);

  localparam int unsigned RespLatency = 4;

  logic [RespLatency-1:0] take_q;
  logic [            3:0] waiting;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Keep the reads accepted in the last four cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= '0;
    end else begin
      take_q <= {take_q[RespLatency-2:0], req_take};
    end
  end

  assign waiting = 4'(take_q[0]) + 4'(take_q[1]) + 4'(take_q[2]) + 4'(take_q[3]);

  // Environment: the frame store answers every read exactly four cycles
  // after it is accepted (proved by pxt_frame_store)
  always_comb begin
    if (rst_n) begin
      assume (store_match_resp_valid == take_q[RespLatency-1]);
    end
  end

  // Tags waiting are the reads not yet answered, at most four of eight
  always_comb begin
    if (rst_n) begin
      assert (tag_count == waiting);
      assert (tag_count <= 4'(RespLatency));
      assert (tag_in_ready);
    end
  end

  // Reach four tags waiting
  always_comb begin
    if (rst_n) begin
      cover (tag_count == 4'(RespLatency));
    end
  end

endmodule

bind pxt_match_load pxt_cover_match_tag_prop u_pxt_cover_match_tag_prop (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .req_take              (req_take),
    .store_match_resp_valid(store_match_resp_valid),
    .tag_in_ready          (tag_in_ready),
    .tag_count             (tag_count)
);
