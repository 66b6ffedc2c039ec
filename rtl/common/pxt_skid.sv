// Skid buffer

module pxt_skid #(
    parameter int unsigned Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  logic             skid_valid_q;
  logic [Width-1:0] skid_data_q;
  logic             out_valid_q;
  logic [Width-1:0] out_data_q;

  logic push;
  logic out_load;  // the output register may take a new beat this cycle

  assign push     = in_valid && !skid_valid_q;
  assign out_load = !out_valid_q || out_ready;

  // Control flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      // Output register refills from the skid entry first, else from input
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      // Output stalled: park the beat in the skid entry
      skid_valid_q <= 1'b1;
    end
  end

  // Data flops (no reset needed)
  always_ff @(posedge clk) begin
    if (out_load) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (push) begin
        out_data_q <= in_data;
      end
    end else if (push) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = !skid_valid_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
