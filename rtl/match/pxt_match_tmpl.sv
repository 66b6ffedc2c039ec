// Template table

module pxt_match_tmpl
  import pxt_pkg::*;
  import pxt_match_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         regs_match_tmpl_valid,
    output logic                                         match_regs_tmpl_ready,
    input  pxt_tmpl_req_t                                regs_match_tmpl_req,
    output logic                                         match_regs_tmpl_rvalid,
    output logic          [TmplCoefW-1:0]                match_regs_tmpl_rdata,
    input  logic                                         mac_tmpl_rd_en,
    input  logic                                         mac_tmpl_set,
    input  logic          [ SpeciesW-1:0]                mac_tmpl_species,
    input  logic          [ TmplRowW-1:0]                mac_tmpl_row,
    output logic          [  NumTaps-1:0][TmplCoefW-1:0] tmpl_mac_row,
    output logic                                         tmpl_mac_hold
);

  logic                                req_take;
  logic                                req_mapped;
  logic                                read_take;
  logic                                write_take;
  logic                                read_wait_q;
  logic                                rvalid_q;
  logic                                read_mapped_q;
  logic [ TmplRowW-1:0]                read_col_q;
  logic [TmplAddrW-1:0]                req_addr;
  logic [TmplAddrW-1:0]                mac_addr;
  logic [TmplAddrW-1:0]                rd_addr;
  logic [TmplCoefW-1:0]                rdata_q;
  logic [  NumTaps-1:0][TmplCoefW-1:0] rd_data;

  function automatic logic [TmplAddrW-1:0] tmpl_addr(logic set, logic [SpeciesW-1:0] species,
                                                     logic [TmplRowW-1:0] row);
    return TmplAddrW'(set) * TmplAddrW'(MaxSpecies * MaxTmplSize) +
        TmplAddrW'(species) * TmplAddrW'(MaxTmplSize) + TmplAddrW'(row);
  endfunction

  // Take nothing in the first cycle after reset
  logic up_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Take a write whenever no read waits, a read only while the MAC array is idle
  assign match_regs_tmpl_ready = up_q && !read_wait_q && !rvalid_q &&
      (regs_match_tmpl_req.write || !mac_tmpl_rd_en);
  // Ask the MAC array for a free cycle before its next candidate
  assign tmpl_mac_hold = up_q && regs_match_tmpl_valid && !regs_match_tmpl_req.write &&
      !read_wait_q && !rvalid_q;

  assign req_take = regs_match_tmpl_valid && match_regs_tmpl_ready;
  assign req_mapped = (regs_match_tmpl_req.row < TmplRowW'(MaxTmplSize)) &&
      (regs_match_tmpl_req.col < TmplRowW'(MaxTmplSize));
  assign read_take = req_take && !regs_match_tmpl_req.write;
  assign write_take = req_take && regs_match_tmpl_req.write && req_mapped;

  assign req_addr = tmpl_addr(
      regs_match_tmpl_req.set, regs_match_tmpl_req.species, regs_match_tmpl_req.row
  );
  assign mac_addr = tmpl_addr(mac_tmpl_set, mac_tmpl_species, mac_tmpl_row);
  assign rd_addr = mac_tmpl_rd_en ? mac_addr : req_addr;

  // One memory per column, so that a coefficient write needs no read
  for (genvar col = 0; col < NumTaps; col++) begin : g_col
    logic col_write;
    assign col_write = write_take && (regs_match_tmpl_req.col == TmplRowW'(col));

    pxt_ram_1r1w #(
        .Depth(TmplRamDepth),
        .Width(TmplCoefW)
    ) u_ram (
        .clk    (clk),
        .wr_en  (col_write),
        .wr_addr(req_addr),
        .wr_data(regs_match_tmpl_req.data),
        .rd_en  (mac_tmpl_rd_en || read_take),
        .rd_addr(rd_addr),
        .rd_data(rd_data[col])
    );
  end

  assign tmpl_mac_row = rd_data;

  // Answer a register read two cycles after it was taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q   <= 1'b0;
      rvalid_q      <= 1'b0;
      read_mapped_q <= 1'b0;
      read_col_q    <= '0;
    end else begin
      read_wait_q <= read_take;
      rvalid_q    <= read_wait_q;
      if (read_take) begin
        read_mapped_q <= req_mapped;
        read_col_q    <= regs_match_tmpl_req.col;
      end
    end
  end

  logic [TmplCoefW-1:0] read_coef;
  always_comb begin
    read_coef = '0;
    for (int unsigned col = 0; col < NumTaps; col++) begin
      if (read_mapped_q && read_col_q == TmplRowW'(col)) begin
        read_coef = rd_data[col];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_wait_q) begin
      rdata_q <= read_coef;
    end
  end

  assign match_regs_tmpl_rvalid = rvalid_q;
  assign match_regs_tmpl_rdata  = rdata_q;

endmodule
