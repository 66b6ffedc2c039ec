// Track table cover points

module pxt_track_cov (
    input logic clk,
    input logic rst_n,
    input logic ion_overflow,
    input logic record_ready,
    input logic search_ready,
    input logic state_job_valid,
    input logic state_job_ready,
    input logic state_site_valid,
    input logic state_site_ready
);

  c_ion_65 :
  cover property (@(posedge clk) disable iff (!rst_n) ion_overflow);

  // Every FIFO full
  c_full_track_record :
  cover property (@(posedge clk) disable iff (!rst_n) !record_ready);

  c_full_track_search :
  cover property (@(posedge clk) disable iff (!rst_n) !search_ready);

  // State discriminator holding the job and its sites
  c_state_job_stall :
  cover property (@(posedge clk) disable iff (!rst_n) state_job_valid && !state_job_ready);

  c_state_site_stall :
  cover property (@(posedge clk) disable iff (!rst_n) state_site_valid && !state_site_ready);

endmodule
