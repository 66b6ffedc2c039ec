// Template table access

module pxt_regs_tmpl
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB setup phase
    input  logic                 setup,
    input  logic [ ApbAddrW-1:0] paddr,
    input  logic                 pwrite,
    input  logic [TmplCoefW-1:0] pwdata,
    input  logic [          3:0] pstrb,
    input  logic                 tmpl_set,
    output logic                 addr_tmpl,
    output logic                 refused,
    output logic                 busy,
    output logic [ ApbDataW-1:0] rdata,

    // Frames in flight per set
    input logic ingest_regs_frame_start,
    input logic ingest_regs_frame_set,
    input logic match_regs_frame_done,
    input logic match_regs_frame_set,

    // Matcher port
    output logic                          regs_match_tmpl_valid,
    input  logic                          match_regs_tmpl_ready,
    output pxt_tmpl_req_t                 regs_match_tmpl_req,
    input  logic                          match_regs_tmpl_rvalid,
    input  logic          [TmplCoefW-1:0] match_regs_tmpl_rdata
);

  localparam logic [ApbAddrW-1:0] AddrTmplFirst = 16'h1000;
  localparam logic [ApbAddrW-1:0] AddrTmplLast = 16'h1FFC;
  localparam logic [3:0] StrbAll = 4'hF;
  localparam int unsigned InFlightW = 4;
  localparam int unsigned NumRows = 2 * MaxSpecies * MaxTmplSize;
  localparam int unsigned RowIdxW = $clog2(NumRows);
  localparam logic [TmplRowW-1:0] LastCol = TmplRowW'(MaxTmplSize - 1);

  logic                                         set_busy;
  logic                                         req_valid_q;
  pxt_tmpl_req_t                                req_q;
  logic                                         wait_q;
  logic          [TmplCoefW-1:0]                rdata_q;
  logic          [          1:0][InFlightW-1:0] in_flight_q;
  logic          [  RowIdxW-1:0]                row_idx;
  logic                                         row_written;
  logic          [  NumRows-1:0]                row_written_q;
  logic                                         fill_q;
  logic          [ TmplRowW-1:0]                fill_col_q;
  logic                                         read_known_q;
  logic                                         take;
  logic                                         last;
  pxt_tmpl_req_t                                port_req;

  function automatic logic [RowIdxW-1:0] row_index(logic set, logic [SpeciesW-1:0] species,
                                                   logic [TmplRowW-1:0] row);
    return RowIdxW'(set) * RowIdxW'(MaxSpecies * MaxTmplSize) +
        RowIdxW'(species) * RowIdxW'(MaxTmplSize) + RowIdxW'(row);
  endfunction

  // Coefficient addresses: species in [11:10], row in [9:6], column in [5:2]
  assign addr_tmpl = paddr[1:0] == 2'b00 && paddr >= AddrTmplFirst && paddr <= AddrTmplLast &&
      paddr[9:6] < TmplRowW'(MaxTmplSize) && paddr[5:2] < TmplRowW'(MaxTmplSize);

  // Refuse a write while a frame of the inactive set is in flight, counting a
  // start reported in this very cycle
  assign set_busy = in_flight_q[!tmpl_set] != '0 ||
      (ingest_regs_frame_start && ingest_regs_frame_set == !tmpl_set);
  assign refused = addr_tmpl && pwrite && pstrb == StrbAll && set_busy;

  // Look up whether the row of the access was written since reset. An index
  // past the last row reads as not written.
  assign row_idx = row_index(!tmpl_set, paddr[11:10], paddr[9:6]);
  assign row_written = (row_idx < RowIdxW'(NumRows)) && row_written_q[row_idx];

  // Request one coefficient of the inactive set and wait for the matcher. The
  // first write to a row after reset writes all of its columns, zero except the
  // addressed one, because the RAM is not reset.
  assign take = req_valid_q && match_regs_tmpl_ready;
  assign last = !fill_q || fill_col_q == LastCol;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q   <= 1'b0;
      req_q         <= '0;
      wait_q        <= 1'b0;
      rdata_q       <= '0;
      fill_q        <= 1'b0;
      fill_col_q    <= '0;
      read_known_q  <= 1'b0;
      row_written_q <= '0;
    end else begin
      if (setup && addr_tmpl && !(pwrite && (pstrb != StrbAll || refused))) begin
        req_valid_q   <= 1'b1;
        req_q.write   <= pwrite;
        req_q.set     <= !tmpl_set;
        req_q.species <= paddr[11:10];
        req_q.row     <= paddr[9:6];
        req_q.col     <= paddr[5:2];
        req_q.data    <= pwdata;
        fill_q        <= pwrite && !row_written;
        fill_col_q    <= '0;
        read_known_q  <= row_written;
        if (pwrite) begin
          row_written_q[row_idx] <= 1'b1;
        end
      end else if (take && !last) begin
        fill_col_q <= fill_col_q + 1'b1;
      end else if (take) begin
        req_valid_q <= 1'b0;
        wait_q      <= !req_q.write;
      end
      if (match_regs_tmpl_rvalid && wait_q) begin
        wait_q  <= 1'b0;
        rdata_q <= read_known_q ? match_regs_tmpl_rdata : '0;
      end
    end
  end

  // Walk the columns while filling a row
  always_comb begin
    port_req = req_q;
    if (fill_q) begin
      port_req.col  = fill_col_q;
      port_req.data = (fill_col_q == req_q.col) ? req_q.data : '0;
    end
  end

  // Count the frames in flight of each set
  for (genvar t = 0; t < 2; t++) begin : g_in_flight
    logic up;
    logic down;
    assign up   = ingest_regs_frame_start && ingest_regs_frame_set == 1'(t);
    assign down = match_regs_frame_done && match_regs_frame_set == 1'(t);
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_flight_q[t] <= '0;
      end else if (up != down) begin
        in_flight_q[t] <= up ? in_flight_q[t] + 1'b1 : in_flight_q[t] - 1'b1;
      end
    end
  end

  assign busy                  = req_valid_q || wait_q;
  assign rdata                 = {{(ApbDataW - TmplCoefW) {rdata_q[TmplCoefW-1]}}, rdata_q};
  assign regs_match_tmpl_valid = req_valid_q;
  assign regs_match_tmpl_req   = port_req;

endmodule
