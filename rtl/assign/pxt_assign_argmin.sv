// Assignment argmin tree

module pxt_assign_argmin #(
    parameter int unsigned Inputs = 64,
    parameter int unsigned KeyW   = 8,
    parameter int unsigned DataW  = 8
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic [        Inputs-1:0][ KeyW-1:0] in_key,
    input  logic [        Inputs-1:0][DataW-1:0] in_data,
    output logic                                 out_valid,
    output logic [$clog2(Inputs)-1:0]            out_index,
    output logic [          KeyW-1:0]            out_key,
    output logic [         DataW-1:0]            out_data
);

  localparam int unsigned IndexW = $clog2(Inputs);
  localparam int unsigned FirstLevels = IndexW / 2;
  localparam int unsigned Mid = Inputs >> FirstLevels;

  typedef struct packed {
    logic [KeyW-1:0]   key;
    logic [IndexW-1:0] index;
    logic [DataW-1:0]  data;
  } pxt_argmin_entry_t;

  // Keep the left entry unless the right one is strictly less, so ties go
  // to the lower index
  function automatic pxt_argmin_entry_t pick(pxt_argmin_entry_t left, pxt_argmin_entry_t right);
    return (right.key < left.key) ? right : left;
  endfunction

  pxt_argmin_entry_t [Inputs-1:0] leaf;
  pxt_argmin_entry_t [   Mid-1:0] mid;
  pxt_argmin_entry_t [   Mid-1:0] mid_q;
  pxt_argmin_entry_t              root;
  logic                           mid_valid_q;

  always_comb begin
    for (int unsigned i = 0; i < Inputs; i++) begin
      leaf[i].key   = in_key[i];
      leaf[i].index = IndexW'(i);
      leaf[i].data  = in_data[i];
    end
  end

  // Reduce to Mid entries: groups of four with every pair compared at once,
  // then pairs
  always_comb begin
    pxt_argmin_entry_t [Inputs/4-1:0] quad;
    pxt_argmin_entry_t [Inputs/4-1:0] level;
    for (int unsigned g = 0; g < Inputs / 4; g++) begin
      logic [3:0] win;
      for (int unsigned i = 0; i < 4; i++) begin
        win[i] = 1'b1;
        for (int unsigned k = 0; k < 4; k++) begin
          if (k < i) begin
            win[i] &= (leaf[4*g+i].key < leaf[4*g+k].key);
          end else if (k > i) begin
            win[i] &= (leaf[4*g+i].key <= leaf[4*g+k].key);
          end
        end
      end
      quad[g] = '0;
      for (int unsigned i = 0; i < 4; i++) begin
        quad[g] |= win[i] ? leaf[4*g+i] : '0;
      end
    end
    level = quad;
    for (int unsigned l = 0; l < FirstLevels - 2; l++) begin
      for (int unsigned i = 0; i < (Inputs >> (l + 3)); i++) begin
        level[i] = pick(level[2*i], level[2*i+1]);
      end
    end
    mid = level[Mid-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
    end else begin
      mid_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mid_q <= mid;
    end
  end

  // Reduce to one entry with every pair compared at once, which takes one
  // comparator delay instead of one a level, because the result drives the
  // cost RAM address in the same cycle
  always_comb begin
    logic [Mid-1:0] win;
    for (int unsigned i = 0; i < Mid; i++) begin
      win[i] = 1'b1;
      for (int unsigned k = 0; k < Mid; k++) begin
        if (k < i) begin
          win[i] &= (mid_q[i].key < mid_q[k].key);
        end else if (k > i) begin
          win[i] &= (mid_q[i].key <= mid_q[k].key);
        end
      end
    end
    root = '0;
    for (int unsigned i = 0; i < Mid; i++) begin
      root |= win[i] ? mid_q[i] : '0;
    end
  end

  assign out_valid = mid_valid_q;
  assign out_index = root.index;
  assign out_key   = root.key;
  assign out_data  = root.data;

endmodule
