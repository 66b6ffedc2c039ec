// Frame store segment writer

module pxt_frame_store_writer
  import pxt_pkg::*;
#(
    localparam int unsigned WordW    = WordPixels * PixW,
    localparam int unsigned RamAddrW = YW + XW - SegAddrW
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  ingest_store_wr_valid,
    input  pxt_pix_wr_t                           ingest_store_wr,
    input  logic                                  alloc_free,
    input  logic        [   BankW-1:0]            alloc_bank,
    input  logic                                  frame_abort,
    output logic                                  frame_alloc,
    output logic        [   BankW-1:0]            frame_bank,
    output logic                                  write_next_valid,
    output logic                                  write_valid,
    output logic        [   BankW-1:0]            write_bank,
    output logic        [RamAddrW-1:0]            write_addr,
    output logic        [SegWords-1:0][WordW-1:0] write_data,
    output logic                                  write_row_done,
    output logic                                  write_frame_done,
    output logic        [      YW-1:0]            write_row
);

  logic                                  frame_open_q;
  logic        [    BankW-1:0]           frame_bank_q;
  logic                                  beat_accept;
  logic                                  beat_valid_s1;
  // The start flag is used at the port only
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_pix_wr_t                           beat_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  segment_end_s1;
  logic                                  write_go;
  logic        [SegPixels-1:0][PixW-1:0] segment_q;
  logic                                  write_valid_q;
  logic        [    BankW-1:0]           write_bank_q;
  logic        [ RamAddrW-1:0]           write_addr_q;
  logic                                  write_row_done_q;
  logic                                  write_frame_done_q;
  logic        [       YW-1:0]           write_row_q;

  // Accept beats
  assign frame_alloc = ingest_store_wr_valid && ingest_store_wr.sof && alloc_free;
  assign beat_accept = frame_alloc ||
      (ingest_store_wr_valid && !ingest_store_wr.sof && frame_open_q && !frame_abort);

  // Track the open frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      frame_bank_q <= '0;
    end else begin
      if (frame_alloc) begin
        frame_open_q <= !ingest_store_wr.eof;
        frame_bank_q <= alloc_bank;
      end else if (frame_abort || (beat_accept && ingest_store_wr.eof) ||
                   (ingest_store_wr_valid && ingest_store_wr.sof)) begin
        frame_open_q <= 1'b0;
      end
    end
  end

  assign frame_bank = frame_bank_q;

  // Register the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= beat_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      beat_s1 <= ingest_store_wr;
    end
  end

  // Collect the segment
  assign segment_end_s1 = (beat_s1.x[SegAddrW-1:0] == SegAddrW'(SegPixels - 1)) || beat_s1.eol;

  // The next-cycle write is announced without the abort term to keep the
  // abort input off the readers' ready paths. A killed write only costs a
  // reader one idle cycle.
  assign write_next_valid = beat_valid_s1 && segment_end_s1;
  assign write_go = write_next_valid && !frame_abort;

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      segment_q[beat_s1.x[SegAddrW-1:0]] <= beat_s1.data;
    end
  end

  // Issue the segment write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_go;
    end
  end

  always_ff @(posedge clk) begin
    if (write_go) begin
      write_bank_q       <= frame_bank_q;
      write_addr_q       <= {beat_s1.y, beat_s1.x[XW-1:SegAddrW]};
      write_row_done_q   <= beat_s1.eol;
      write_frame_done_q <= beat_s1.eof;
      write_row_q        <= beat_s1.y;
    end
  end

  assign write_valid      = write_valid_q;
  assign write_bank       = write_bank_q;
  assign write_addr       = write_addr_q;
  assign write_data       = segment_q;
  assign write_row_done   = write_row_done_q;
  assign write_frame_done = write_frame_done_q;
  assign write_row        = write_row_q;

endmodule
