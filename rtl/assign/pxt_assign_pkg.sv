// Assignment engine arithmetic

package pxt_assign_pkg;

  localparam int unsigned SumW = 28;

  typedef logic [SumW-1:0] pxt_sum_t;

  // Parallel-prefix adder, written out because the synthesis adder is a
  // ripple chain that does not fit the column update in one cycle
  function automatic pxt_sum_t fast_add(pxt_sum_t a, pxt_sum_t b);
    pxt_sum_t generate_bits;
    pxt_sum_t propagate_bits;
    pxt_sum_t next_generate;
    pxt_sum_t next_propagate;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int unsigned d = 1; d < SumW; d = d * 2) begin
      next_generate  = generate_bits;
      next_propagate = propagate_bits;
      for (int unsigned i = d; i < SumW; i++) begin
        next_generate[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-d]);
        next_propagate[i] = propagate_bits[i] & propagate_bits[i-d];
      end
      generate_bits  = next_generate;
      propagate_bits = next_propagate;
    end
    return (a ^ b) ^ {generate_bits[SumW-2:0], 1'b0};
  endfunction

  // Three operands to two, with a carry into bit 0
  function automatic pxt_sum_t [1:0] carry_save(pxt_sum_t a, pxt_sum_t b, pxt_sum_t c,
                                                logic carry_in);
    pxt_sum_t [1:0] out;
    logic [SumW-2:0] majority;
    majority = (a[SumW-2:0] & b[SumW-2:0]) | (a[SumW-2:0] & c[SumW-2:0]) |
        (b[SumW-2:0] & c[SumW-2:0]);
    out[0] = a ^ b ^ c;
    out[1] = {majority, carry_in};
    return out;
  endfunction

  function automatic pxt_sum_t add3(pxt_sum_t a, pxt_sum_t b, pxt_sum_t c);
    pxt_sum_t [1:0] partial;
    partial = carry_save(a, b, c, 1'b0);
    return fast_add(partial[0], partial[1]);
  endfunction

  // a + b + c - d
  function automatic pxt_sum_t add3_sub(pxt_sum_t a, pxt_sum_t b, pxt_sum_t c, pxt_sum_t d);
    pxt_sum_t [1:0] first;
    pxt_sum_t [1:0] second;
    first  = carry_save(a, b, c, 1'b0);
    second = carry_save(first[0], first[1], ~d, 1'b1);
    return fast_add(second[0], second[1]);
  endfunction

  // a + b - c - d
  function automatic pxt_sum_t add_sub2(pxt_sum_t a, pxt_sum_t b, pxt_sum_t c, pxt_sum_t d);
    pxt_sum_t [1:0] first;
    pxt_sum_t [1:0] second;
    first  = carry_save(a, b, ~c, 1'b1);
    second = carry_save(first[0], first[1], ~d, 1'b1);
    return fast_add(second[0], second[1]);
  endfunction

  // a - b
  function automatic pxt_sum_t sub(pxt_sum_t a, pxt_sum_t b);
    pxt_sum_t [1:0] partial;
    partial = carry_save(a, ~b, '0, 1'b1);
    return fast_add(partial[0], partial[1]);
  endfunction

endpackage
