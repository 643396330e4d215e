// ============================================================================
// tb_zf_sched_bound.sv
// Scheduler testbench, worst-case halves back to back
// ============================================================================

module tb_zf_sched_bound;

  tb_zf_sched #(.BOUND_ONLY(1'b1)) u_tb ();

endmodule
