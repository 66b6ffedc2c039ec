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
