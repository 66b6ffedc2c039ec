// Bad-pixel replacement

module pxt_ingest_replace
  import pxt_pkg::*;
  import pxt_ingest_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        code_valid,
    input  pxt_ingest_side_t            code_side,
    input  logic             [PixW-1:0] code_data,
    output logic                        store_valid,
    output pxt_ingest_side_t            store_side,
    output logic             [PixW-1:0] store_data,
    output logic                        store_abort,
    output logic                        store_flagged
);

  localparam int unsigned LookAhead = 8;
  localparam int unsigned Depth = LookAhead + 4;
  localparam int unsigned LineCountW = $clog2(Depth + 1);
  localparam int unsigned SumW = PixW + 1;

  typedef struct packed {
    logic             pix;
    pxt_ingest_side_t side;
    logic [PixW-1:0]  data;
  } entry_t;

  // Line of pixels waiting for their right neighbours
  entry_t           [     Depth-1:0] line_q;
  entry_t           [     Depth-1:0] line_d;
  logic             [LineCountW-1:0] count_q;
  logic             [LineCountW-1:0] count_d;
  logic             [     Depth-1:0] slot_valid;
  entry_t                            head;
  entry_t                            in_entry;
  logic                              in_beat;
  logic                              bypass;
  logic                              push;
  logic                              pop;
  logic                              emit_abort;
  logic                              row_closed;
  logic                              head_ready;

  // Neighbours of the head
  logic                              left_valid_q;
  logic             [      PixW-1:0] left_q;
  logic                              left_ok;
  logic                              right_found;
  logic             [      PixW-1:0] right;
  logic                              row_open;
  logic signed      [      SumW-1:0] sum;
  // The mean drops the low bit of the rounded sum
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed      [      SumW-1:0] sum_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [      PixW-1:0] head_code;

  // Output beat
  logic                              out_pix_q;
  logic                              out_abort_q;
  pxt_ingest_side_t                  out_side_q;
  logic             [      PixW-1:0] out_data_q;
  logic                              out_busy;

  assign in_beat  = code_valid || code_side.abort_frame;
  assign in_entry = '{pix: code_valid, side: code_side, data: code_data};
  assign head     = line_q[0];
  assign out_busy = out_pix_q || out_abort_q;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      slot_valid[i] = LineCountW'(i) < count_q;
    end
  end

  // Pass beats straight through while nothing waits, unless they need look-ahead
  assign bypass = in_beat && count_q == '0 && !out_busy && !(code_valid && code_side.list);
  assign push   = in_beat && !bypass;

  // Find whether the head's row has ended within the look-ahead
  always_comb begin
    row_closed = 1'b0;
    for (int unsigned i = 0; i < LookAhead; i++) begin
      if (slot_valid[i] && line_q[i].pix && line_q[i].side.eol) begin
        row_closed = 1'b1;
      end
    end
    for (int unsigned i = 1; i <= LookAhead; i++) begin
      if (slot_valid[i] && (line_q[i].side.abort_frame || (line_q[i].pix && line_q[i].side.sof))) begin
        row_closed = 1'b1;
      end
    end
  end

  assign head_ready = slot_valid[0] &&
      (!head.pix || !head.side.list || row_closed || slot_valid[LookAhead]);

  // An abort leaves first, alone, and the pixel that carried it stays
  assign emit_abort = slot_valid[0] && head.side.abort_frame;
  assign pop = emit_abort ? !head.pix : head_ready;

  // Search the right neighbour
  always_comb begin
    right_found = 1'b0;
    right       = '0;
    row_open    = head.pix && !head.side.eol;
    for (int unsigned i = 1; i <= LookAhead; i++) begin
      if (!slot_valid[i] || !line_q[i].pix || line_q[i].side.abort_frame || line_q[i].side.sof) begin
        row_open = 1'b0;
      end
      if (row_open && !right_found && !line_q[i].side.bad) begin
        right_found = 1'b1;
        right       = line_q[i].data;
      end
      if (line_q[i].side.eol) begin
        row_open = 1'b0;
      end
    end
  end

  // Replace the head from its neighbours
  assign left_ok   = left_valid_q && !head.side.sof;
  assign sum       = $signed({left_q[PixW-1], left_q}) + $signed({right[PixW-1], right});
  assign sum_round = sum + SumW'(1);

  always_comb begin
    head_code = head.data;
    if (head.side.bad) begin
      if (left_ok && right_found) begin
        head_code = sum_round[SumW-1:1];
      end else if (left_ok) begin
        head_code = left_q;
      end else if (right_found) begin
        head_code = right;
      end
    end
  end

  // Shift the line and append the new beat
  always_comb begin
    line_d  = line_q;
    count_d = count_q;
    if (pop) begin
      for (int unsigned i = 0; i + 1 < Depth; i++) begin
        line_d[i] = line_q[i+1];
      end
      count_d = count_q - 1'b1;
    end else if (emit_abort) begin
      line_d[0].side.abort_frame = 1'b0;
    end
    if (push) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (LineCountW'(i) == count_d) begin
          line_d[i] = in_entry;
        end
      end
      count_d = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || push || emit_abort) begin
      line_q <= line_d;
    end
  end

  // Track the last good pixel of the row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_valid_q <= 1'b0;
      left_q       <= '0;
    end else if (pop && head.pix) begin
      if (head.side.eol) begin
        left_valid_q <= 1'b0;
      end else if (!head.side.bad) begin
        left_valid_q <= 1'b1;
        left_q       <= head.data;
      end else if (head.side.sof) begin
        left_valid_q <= 1'b0;
      end
    end
  end

  // Register the beat that leaves the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pix_q   <= 1'b0;
      out_abort_q <= 1'b0;
    end else begin
      out_pix_q   <= pop && head.pix && !emit_abort;
      out_abort_q <= emit_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || emit_abort) begin
      out_side_q <= head.side;
      out_data_q <= head_code;
    end
  end

  assign store_valid   = out_pix_q || (bypass && code_valid);
  assign store_abort   = out_abort_q || (bypass && code_side.abort_frame);
  assign store_side    = out_busy ? out_side_q : code_side;
  assign store_data    = out_busy ? out_data_q : code_data;
  assign store_flagged = store_valid && (store_data == PixSatHigh || store_data == PixSatLow);

endmodule
