// FIFO checks

module pxt_fifo_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [Width-1:0]           in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [Width-1:0]           out_data,
    input logic [$clog2(Depth+1)-1:0] count
);

  logic push;
  logic pop;
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  a_no_push_full : assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && count == Depth |-> !in_ready)
    else $error("pxt_fifo_chk %m: push accepted while full");

  a_no_pop_empty : assert property (@(posedge clk) disable iff (!rst_n)
      count == 0 |-> !out_valid)
    else $error("pxt_fifo_chk %m: out_valid while empty");

  a_ready_full : assert property (@(posedge clk) disable iff (!rst_n)
      in_ready == (count < Depth))
    else $error("pxt_fifo_chk %m: in_ready does not match count");

  a_count_range : assert property (@(posedge clk) disable iff (!rst_n)
      count <= Depth)
    else $error("pxt_fifo_chk %m: count above Depth");

  a_count_step : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=>
      count == $past(count) + ($past(push) ? 1 : 0) - ($past(pop) ? 1 : 0))
    else $error("pxt_fifo_chk %m: count does not follow pushes and pops");

  a_out_hold : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data))
    else $error("pxt_fifo_chk %m: out_valid/out_data changed before out_ready");

  a_out_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({in_ready, out_valid, count}))
    else $error("pxt_fifo_chk %m: X on a control output");

  // ---- Formal properties (also proved in dv/formal/pxt_fifo_prop.sv) ----

  // Flop storage only: the RAM path shows a beat one read after count has it
  if (Width * Depth <= 4096 || Depth <= 2) begin : g_flop_valid
    a_valid_count :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0))
    else $error("pxt_fifo_chk %m: out_valid does not match count");
  end

  // Follow one beat in about four, as the proof follows any one beat
  localparam int unsigned CntW = $clog2(Depth + 1);

  logic             token_q;
  logic [ CntW-1:0] token_ahead_q;
  logic [Width-1:0] token_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q       <= 1'b0;
      token_ahead_q <= '0;
      token_data_q  <= '0;
    end else if (push && !token_q && $urandom_range(3) == 0) begin
      token_q       <= 1'b1;
      token_ahead_q <= count - CntW'(pop);
      token_data_q  <= in_data;
    end else if (token_q && pop) begin
      if (token_ahead_q == '0) begin
        token_q <= 1'b0;
      end else begin
        token_ahead_q <= token_ahead_q - 1'b1;
      end
    end
  end

  a_token_inside :
  assert property (@(posedge clk) disable iff (!rst_n) token_q |-> token_ahead_q < count)
  else
    $error("pxt_fifo_chk %m: tracked beat lost, %0d ahead of it, count %0d", token_ahead_q, count);

  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_q && pop && token_ahead_q == 0 |-> out_data == token_data_q)
  else $error("pxt_fifo_chk %m: tracked beat out as %h, expected %h", out_data, token_data_q);

  // ---- End of formal properties ----

  // Order and content: a shadow queue of the beats inside
  logic [Width-1:0] shadow[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (pop) begin
        if (shadow.size() == 0) begin
          $error("pxt_fifo_chk %m: pop with nothing inside");
        end else begin
          if (out_data !== shadow[0]) begin
            $error("pxt_fifo_chk %m: out_data %h, expected %h", out_data, shadow[0]);
          end
          void'(shadow.pop_front());
        end
      end
      if (push) begin
        shadow.push_back(in_data);
      end
    end
  end

endmodule
