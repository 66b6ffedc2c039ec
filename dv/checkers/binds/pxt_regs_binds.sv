// Register checker binds

bind pxt_regs pxt_apb_chk u_pxt_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
);

bind pxt_regs pxt_regs_chk #(
    .StateW($bits(
        {enable_q, shadow_q, live_q, gate_q, ring_base_q, ring_slots_q, ring_tail_q, irq_enable}
    )),
    .ActiveW($bits(active_q))
) u_pxt_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .access(access),
    .pslverr(pslverr),
    .pwrite(pwrite),
    .ingest_regs_capture(ingest_regs_capture),
    .regs_ingest_commit_pending(regs_ingest_commit_pending),
    .tmpl_set(tmpl_set_q),
    .regs_result_ring_clear(regs_result_ring_clear),
    .writable_state({
      enable_q, shadow_q, live_q, gate_q, ring_base_q, ring_slots_q, ring_tail_q, irq_enable
    }),
    .active_state(active_q),
    .counters_value(counters_value),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq)
);
