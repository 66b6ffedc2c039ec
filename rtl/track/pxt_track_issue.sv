// Job and site issue against a FIFO credit

module pxt_track_issue
  import pxt_pkg::*;
#(
    parameter  int unsigned FifoDepth = 4,
    parameter  int unsigned Latency   = 2,
    localparam int unsigned FifoCntW  = $clog2(FifoDepth + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                issue_start,
    input  logic [ IonCntW-1:0] issue_sites,
    output logic                issue_job_valid,
    input  logic                issue_job_ready,
    input  logic [FifoCntW-1:0] issue_fifo_count,
    output logic                issue_valid,
    output logic [ IonIdxW-1:0] issue_site,
    output logic                issue_last,
    output logic                issue_sent
);

  localparam int unsigned FlightW = $clog2(Latency + 1);
  localparam int unsigned CreditW = FifoCntW + FlightW;

  typedef enum logic [1:0] {
    StIdle,
    StJob,
    StSites
  } pxt_track_issue_state_e;

  pxt_track_issue_state_e               state_q;
  logic                   [IonCntW-1:0] sites_q;
  logic                   [IonCntW-1:0] next_q;
  logic                   [Latency-1:0] flight_q;
  logic                   [FlightW-1:0] flight;

  // Count the beats between issue and the FIFO
  always_comb begin
    flight = '0;
    for (int unsigned stage = 0; stage < Latency; stage++) begin
      flight = flight + FlightW'(flight_q[stage]);
    end
  end

  assign issue_valid = (state_q == StSites) && (next_q != sites_q) &&
      (CreditW'(issue_fifo_count) + CreditW'(flight) < CreditW'(FifoDepth));
  assign issue_site = IonIdxW'(next_q);
  assign issue_last = (next_q + 1'b1 == sites_q);
  assign issue_job_valid = (state_q == StJob);
  assign issue_sent = (issue_job_valid && issue_job_ready && sites_q == '0) ||
      (issue_valid && issue_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= StIdle;
      sites_q  <= '0;
      next_q   <= '0;
      flight_q <= '0;
    end else begin
      flight_q <= Latency'({flight_q, issue_valid});
      case (state_q)
        StIdle: begin
          if (issue_start) begin
            sites_q <= issue_sites;
            next_q  <= '0;
            state_q <= StJob;
          end
        end

        StJob: begin
          if (issue_job_ready) begin
            state_q <= (sites_q == '0) ? StIdle : StSites;
          end
        end

        StSites: begin
          if (issue_valid) begin
            next_q <= next_q + 1'b1;
            if (issue_last) begin
              state_q <= StIdle;
            end
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

endmodule
