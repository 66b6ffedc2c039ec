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
