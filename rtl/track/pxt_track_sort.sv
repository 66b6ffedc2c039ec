// Ion insertion sorter

module pxt_track_sort
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sort_clear,
    input  logic                         sort_insert_valid,
    input  pxt_track_ion_t               sort_insert,
    output pxt_track_ion_t [MaxIons-1:0] sort_ion
);

  pxt_track_ion_t [MaxIons-1:0] ion_q;
  logic           [IonCntW-1:0] count_q;
  logic           [MaxIons-1:0] after;

  // Mark the held ions that go after the new one; empty places count as after
  always_comb begin
    for (int unsigned q = 0; q < MaxIons; q++) begin
      after[q] = (IonCntW'(q) >= count_q) || (ion_q[q].x > sort_insert.x);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (sort_clear) begin
      count_q <= '0;
    end else if (sort_insert_valid && count_q < IonCntW'(MaxIons)) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Shift the later ions up by one and drop the new one into the gap
  always_ff @(posedge clk) begin
    if (sort_insert_valid && !sort_clear) begin
      for (int unsigned q = 0; q < MaxIons; q++) begin
        if (q > 0 && after[q-1]) begin
          ion_q[q] <= ion_q[q-1];
        end else if (after[q]) begin
          ion_q[q] <= sort_insert;
        end
      end
    end
  end

  assign sort_ion = ion_q;

endmodule
