// Skid buffer checks

module pxt_skid_chk #(
    parameter int unsigned Width = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [Width-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [Width-1:0] out_data
);

  logic push;
  logic pop;
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  logic [Width-1:0] shadow[$];

  a_out_hold : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data))
    else $error("pxt_skid_chk %m: out_valid/out_data changed before out_ready");

  a_ctrl_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({in_ready, out_valid}))
    else $error("pxt_skid_chk %m: X on a control output");

  // ---- Formal properties (also proved in dv/formal/pxt_skid_prop.sv) ----

  // Count the beats inside and follow one beat in about four
  logic [      1:0] beats_q;
  logic             token_q;
  logic [      1:0] token_ahead_q;
  logic [Width-1:0] token_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q       <= '0;
      token_q       <= 1'b0;
      token_ahead_q <= '0;
      token_data_q  <= '0;
    end else begin
      beats_q <= beats_q + 2'(push) - 2'(pop);
      if (push && !token_q && $urandom_range(3) == 0) begin
        token_q       <= 1'b1;
        token_ahead_q <= beats_q - 2'(pop);
        token_data_q  <= in_data;
      end else if (token_q && pop) begin
        if (token_ahead_q == '0) begin
          token_q <= 1'b0;
        end else begin
          token_ahead_q <= token_ahead_q - 1'b1;
        end
      end
    end
  end

  a_beats_range :
  assert property (@(posedge clk) disable iff (!rst_n) beats_q <= 2)
  else $error("pxt_skid_chk %m: %0d beats inside", beats_q);

  a_ready_beats :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (beats_q < 2))
  else $error("pxt_skid_chk %m: in_ready %0b with %0d beats inside", in_ready, beats_q);

  a_valid_beats :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (beats_q != 0))
  else $error("pxt_skid_chk %m: out_valid %0b with %0d beats inside", out_valid, beats_q);

  a_token_inside :
  assert property (@(posedge clk) disable iff (!rst_n) token_q |-> token_ahead_q < beats_q)
  else
    $error(
        "pxt_skid_chk %m: tracked beat lost, %0d ahead of it, %0d inside", token_ahead_q, beats_q
    );

  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_q && pop && token_ahead_q == 0 |-> out_data == token_data_q)
  else $error("pxt_skid_chk %m: tracked beat out as %h, expected %h", out_data, token_data_q);

  // ---- End of formal properties ----

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (!in_ready && shadow.size() != 2) begin
        $error("pxt_skid_chk %m: in_ready low with %0d beats inside", shadow.size());
      end
      if (out_valid != (shadow.size() != 0)) begin
        $error("pxt_skid_chk %m: out_valid %0b with %0d beats inside", out_valid, shadow.size());
      end
      if (pop) begin
        if (shadow.size() == 0) begin
          $error("pxt_skid_chk %m: pop with nothing inside");
        end else begin
          if (out_data !== shadow[0]) begin
            $error("pxt_skid_chk %m: out_data %h, expected %h", out_data, shadow[0]);
          end
          void'(shadow.pop_front());
        end
      end
      if (push) begin
        shadow.push_back(in_data);
        if (shadow.size() > 2) begin
          $error("pxt_skid_chk %m: more than two beats inside");
        end
      end
    end
  end

endmodule
