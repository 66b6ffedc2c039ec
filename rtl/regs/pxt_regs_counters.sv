// Register counters and interrupt

module pxt_regs_counters
  import pxt_pkg::*;
#(
    parameter int unsigned NumCounters = 22
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  pxt_count_inc_t                               all_regs_count,
    input  logic                                         irq_clear_valid,
    input  logic           [     NumIrq-1:0]             irq_clear_mask,
    input  logic                                         irq_enable_valid,
    input  logic           [     NumIrq-1:0]             irq_enable_value,
    input  logic                                         tmpl_refused,
    output logic           [NumCounters-1:0][CountW-1:0] counters_value,
    output logic           [     NumIrq-1:0]             irq_status,
    output logic           [     NumIrq-1:0]             irq_enable,
    output logic                                         irq,
    output logic                                         records_owed
);

  // At most eight frames are in flight (checked at the top), so four bits
  // never saturate
  localparam int unsigned OwedW = 4;

  logic [NumCounters-1:0]             count_inc;
  logic [NumCounters-1:0][CountW-1:0] count_q;
  logic [     NumIrq-1:0]             irq_set;
  logic [     NumIrq-1:0]             status_q;
  logic [     NumIrq-1:0]             status_d;
  logic [     NumIrq-1:0]             enable_q;
  logic [     NumIrq-1:0]             enable_d;
  logic                               irq_q;
  logic [      OwedW-1:0]             owed_q;
  logic                               owed_up;
  logic                               owed_down;

  // Map increments to counters in address order
  always_comb begin
    count_inc = '0;
    count_inc[0] = all_regs_count.frame_seen;
    count_inc[1] = all_regs_count.frame_accepted;
    for (int unsigned i = 0; i < NumAbortCauses; i++) begin
      count_inc[2+i] = all_regs_count.abort_cause[i];
    end
    count_inc[7]  = all_regs_count.flagged_pixel;
    count_inc[8]  = all_regs_count.cal_error;
    count_inc[9]  = all_regs_count.cand_overflow;
    count_inc[10] = all_regs_count.ion_overflow;
    count_inc[11] = all_regs_count.record_written;
    count_inc[12] = all_regs_count.record_overflow;
    count_inc[13] = all_regs_count.write_error;
    count_inc[14] = all_regs_count.event_dropped;
    count_inc[15] = all_regs_count.ion_lost;
    count_inc[16] = all_regs_count.reorder;
    count_inc[17] = tmpl_refused;
    count_inc[18] = all_regs_count.state_dropped;
    count_inc[19] = all_regs_count.rot_coasted;
    count_inc[20] = all_regs_count.rot_rejected;
    count_inc[21] = all_regs_count.rot_lost;
  end

  for (genvar c = 0; c < NumCounters; c++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[c] <= '0;
      end else if (count_inc[c]) begin
        count_q[c] <= count_q[c] + 1'b1;
      end
    end
  end

  assign counters_value = count_q;

  // Map increments to interrupt sources
  always_comb begin
    irq_set                     = '0;
    irq_set[IrqFrameDone]       = all_regs_count.record_written;
    irq_set[IrqMalformed]       = |all_regs_count.abort_cause;
    irq_set[IrqOverflow]        = all_regs_count.record_overflow;
    irq_set[IrqWriteError]      = all_regs_count.write_error;
    irq_set[IrqIonLost]         = all_regs_count.ion_lost;
    irq_set[IrqReorder]         = all_regs_count.reorder;
    irq_set[IrqOrderAcquired]   = all_regs_count.order_acquired;
    irq_set[IrqCalError]        = all_regs_count.cal_error;
    irq_set[IrqCandOverflow]    = all_regs_count.cand_overflow;
    irq_set[IrqTemplateRefused] = tmpl_refused;
    irq_set[IrqEventDropped]    = all_regs_count.event_dropped;
  end

  // Clear by writing ones; a set in the same cycle wins
  always_comb begin
    status_d = status_q;
    if (irq_clear_valid) begin
      status_d = status_d & ~irq_clear_mask;
    end
    status_d = status_d | irq_set;
    enable_d = irq_enable_valid ? irq_enable_value : enable_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      enable_q <= enable_d;
      irq_q    <= |(status_d & enable_d);
    end
  end

  // Count accepted frames whose record is not yet published or dropped
  assign owed_up   = all_regs_count.frame_accepted && !(all_regs_count.record_written ||
      all_regs_count.record_overflow);
  assign owed_down = !all_regs_count.frame_accepted && (all_regs_count.record_written ||
      all_regs_count.record_overflow);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (owed_up && owed_q != '1) begin
      owed_q <= owed_q + 1'b1;
    end else if (owed_down && owed_q != '0) begin
      owed_q <= owed_q - 1'b1;
    end
  end

  // Cover the cycle of an acceptance, before the count shows it
  assign records_owed = all_regs_count.frame_accepted || (owed_q != '0);

  assign irq_status   = status_q;
  assign irq_enable   = enable_q;
  assign irq          = irq_q;

endmodule
