// ============================================================================
// zf_top.sv
// Concatenated BCH FEC for one OTU4 port
// ============================================================================

module zf_top
  import zf_pkg::*;
  import zf_xupd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic  i_line_rx_valid,
  input word_t i_line_rx_data,

  output logic  o_rx_valid,
  output word_t o_rx_data,
  output logic  o_rx_sof,
  output logic  o_rx_in_frame,

  input logic  i_tx_valid,
  input word_t i_tx_data,
  input logic  i_tx_sof,

  output logic  o_line_tx_valid,
  output word_t o_line_tx_data,

  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [          31:0] i_pwdata,
  output logic [          31:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,

  output logic o_irq
);

  // ==========================================================================
  // Registers
  // ==========================================================================

  dec_cfg_t                     dec_cfg;
  logic                         descramble_en;
  logic                         scramble_en;
  logic                         fec_en;
  logic     [       15:0]       lof_time;
  logic                         snapshot;
  logic     [CNT_NUM-1:0][31:0] counters;
  logic                         saturated_evt;

  logic                         align_in_frame;
  logic                         align_oof;
  logic                         align_lof;
  logic                         align_mfas_lock;
  logic                         align_relock_evt;
  logic                         align_oof_evt;
  logic                         align_lof_evt;
  logic                         tx_locked;
  logic                         tx_sof_err_evt;
  logic                         uncorr_evt;
  int_err_t                     int_err;

  zf_regs u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_psel          (i_psel),
    .i_penable       (i_penable),
    .i_pwrite        (i_pwrite),
    .i_paddr         (i_paddr),
    .i_pwdata        (i_pwdata),
    .o_prdata        (o_prdata),
    .o_pready        (o_pready),
    .o_pslverr       (o_pslverr),
    .o_dec_cfg       (dec_cfg),
    .o_descramble_en (descramble_en),
    .o_scramble_en   (scramble_en),
    .o_fec_en        (fec_en),
    .o_lof_time      (lof_time),
    .i_in_frame      (align_in_frame),
    .i_oof           (align_oof),
    .i_lof           (align_lof),
    .i_mfas_lock     (align_mfas_lock),
    .i_tx_locked     (tx_locked),
    .i_oof_evt       (align_oof_evt),
    .i_lof_evt       (align_lof_evt),
    .i_relock_evt    (align_relock_evt),
    .i_tx_sof_err_evt(tx_sof_err_evt),
    .i_uncorr_evt    (uncorr_evt),
    .i_saturated_evt (saturated_evt),
    .i_int_err       (int_err),
    .o_snapshot      (snapshot),
    .i_counters      (counters),
    .o_irq           (o_irq)
  );

  // ==========================================================================
  // Receive alignment
  // ==========================================================================

  logic     align_valid;
  word_t    align_data;
  rx_tag_t  align_tag;
  dec_cfg_t align_cfg;

  zf_rx_align u_rx_align (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_valid        (i_line_rx_valid),
    .i_data         (i_line_rx_data),
    .i_cfg          (dec_cfg),
    .i_descramble_en(descramble_en),
    .i_lof_time     (lof_time),
    .o_valid        (align_valid),
    .o_data         (align_data),
    .o_tag          (align_tag),
    .o_cfg          (align_cfg),
    .o_in_frame     (align_in_frame),
    .o_oof          (align_oof),
    .o_lof          (align_lof),
    .o_mfas_lock    (align_mfas_lock),
    .o_relock_evt   (align_relock_evt),
    .o_oof_evt      (align_oof_evt),
    .o_lof_evt      (align_lof_evt)
  );

  // ==========================================================================
  // Receive store
  // ==========================================================================

  rx_addr_t                     store_wr_addr;
  logic                         store_rd_valid;
  word_t                        store_rd_data;
  logic      [  FLIP_PORTS-1:0] flip_valid;
  flip_req_t [  FLIP_PORTS-1:0] flip;
  logic      [  FLIP_PORTS-1:0] flip_ready;
  logic      [CORR_EVENT_W-1:0] corr_ones;
  logic      [CORR_EVENT_W-1:0] corr_zeros;

  zf_bufctl u_bufctl (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wr_valid  (align_valid),
    .i_wr_data   (align_data),
    .o_wr_addr   (store_wr_addr),
    .o_rd_valid  (store_rd_valid),
    .o_rd_data   (store_rd_data),
    .i_flip_valid(flip_valid),
    .i_flip      (flip),
    .o_flip_ready(flip_ready),
    .o_corr_ones (corr_ones),
    .o_corr_zeros(corr_zeros)
  );

  // ==========================================================================
  // Syndrome accumulation
  // ==========================================================================

  logic                  map_word_valid;
  logic                  map_word_relock;
  logic                  blk_valid;
  logic                  blk_admit;
  dec_cfg_t              blk_cfg;
  rx_addr_t              blk_base;
  in_syn_t  [ IN_CW-1:0] blk_syn_in;
  out_syn_t [OUT_CW-1:0] blk_syn_out;

  zf_rx_map u_rx_map (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (align_valid),
    .i_data       (align_data),
    .i_tag        (align_tag),
    .i_cfg        (align_cfg),
    .i_wr_addr    (store_wr_addr),
    .o_word_valid (map_word_valid),
    .o_word_relock(map_word_relock),
    .o_blk_valid  (blk_valid),
    .o_blk_admit  (blk_admit),
    .o_blk_cfg    (blk_cfg),
    .o_blk_base   (blk_base),
    .o_syn_in     (blk_syn_in),
    .o_syn_out    (blk_syn_out)
  );

  // ==========================================================================
  // Scheduler and decoders
  // ==========================================================================

  logic                                                          in_req_valid;
  logic     [INNER_ENGINES-1:0]                                  in_req_cw_valid;
  in_tag_t                                                       in_req_tag;
  in_syn_t  [INNER_ENGINES-1:0]                                  in_req_syn;
  logic                                                          in_res_valid;
  logic     [INNER_ENGINES-1:0]                                  in_res_cw_valid;
  in_tag_t                                                       in_res_tag;
  in_dec_t  [INNER_ENGINES-1:0]                                  in_res_dec;

  logic                                                          kes_valid;
  logic     [     KES_RATE-1:0]                                  kes_cw_valid;
  lane_t                                                         kes_lane;
  logic     [  SCHED_KES_W-1:0]                                  kes_index;
  out_syn_t [     KES_RATE-1:0]                                  kes_syn;
  logic                                                          kes_first;
  logic                                                          kes_last;
  logic                                                          commit_start;
  lane_t                                                         commit_lane;
  logic                                                          discard_valid;
  lane_t                                                         discard_lane;
  logic                                                          outer_dec_valid;
  out_dec_t                                                      outer_dec;
  logic                                                          outer_done;
  lane_t                                                         outer_done_lane;
  logic     [              5:0]                                  chien_defer;

  logic     [INNER_ENGINES-1:0]                                  in_clear_valid;
  lane_t                                                         in_clear_lane;
  in_cw_t   [INNER_ENGINES-1:0]                                  in_clear_cw;
  logic                                                          out_clear_valid;
  lane_t                                                         out_clear_lane;
  out_cw_t                                                       out_clear_cw;
  logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc_valid;
  lane_t    [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc_lane;
  logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0][OUT_INDEX_W-1:0] out_inc_index;
  out_syn_t [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc;
  logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc_valid;
  lane_t    [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc_lane;
  logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0][ IN_INDEX_W-1:0] in_inc_index;
  in_syn_t  [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc;
  logic     [              1:0]                                  xupd_busy;
  rx_addr_t [              1:0]                                  lane_base;
  iter_t    [              1:0]                                  lane_iter;
  logic     [              1:0]                                  half_start;
  logic     [              1:0]                                  half_inner;

  logic                                                          blk_decoded;
  logic                                                          blk_undecoded;
  logic                                                          blk_cut;
  logic                                                          blk_clean;
  logic     [              8:0]                                  uncorr_inner;
  logic     [              6:0]                                  uncorr_outer;
  logic     [     MAX_ITER-1:0][           5:0]                  corr_iter;
  logic     [              5:0]                                  flip_defer;

  zf_sched u_sched (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_word_valid     (map_word_valid),
    .i_word_relock    (map_word_relock),
    .i_blk_valid      (blk_valid),
    .i_blk_admit      (blk_admit),
    .i_blk_cfg        (blk_cfg),
    .i_blk_base       (blk_base),
    .i_syn_in         (blk_syn_in),
    .i_syn_out        (blk_syn_out),
    .o_in_valid       (in_req_valid),
    .o_in_cw_valid    (in_req_cw_valid),
    .o_in_tag         (in_req_tag),
    .o_in_syn         (in_req_syn),
    .o_kes_valid      (kes_valid),
    .o_kes_cw_valid   (kes_cw_valid),
    .o_kes_lane       (kes_lane),
    .o_kes_index      (kes_index),
    .o_kes_syn        (kes_syn),
    .o_kes_first      (kes_first),
    .o_kes_last       (kes_last),
    .o_commit_start   (commit_start),
    .o_commit_lane    (commit_lane),
    .o_discard_valid  (discard_valid),
    .o_discard_lane   (discard_lane),
    .i_in_clear_valid (in_clear_valid),
    .i_in_clear_lane  (in_clear_lane),
    .i_in_clear_cw    (in_clear_cw),
    .i_out_clear_valid(out_clear_valid),
    .i_out_clear_lane (out_clear_lane),
    .i_out_clear_cw   (out_clear_cw),
    .i_out_inc_valid  (out_inc_valid),
    .i_out_inc_lane   (out_inc_lane),
    .i_out_inc_index  (out_inc_index),
    .i_out_inc        (out_inc),
    .i_in_inc_valid   (in_inc_valid),
    .i_in_inc_lane    (in_inc_lane),
    .i_in_inc_index   (in_inc_index),
    .i_in_inc         (in_inc),
    .i_xupd_busy      (xupd_busy),
    .o_lane_base      (lane_base),
    .o_lane_iter      (lane_iter),
    .o_half_start     (half_start),
    .o_half_inner     (half_inner),
    .i_outer_done     (outer_done),
    .i_outer_done_lane(outer_done_lane),
    .o_blk_decoded    (blk_decoded),
    .o_blk_undecoded  (blk_undecoded),
    .o_blk_cut        (blk_cut),
    .o_blk_clean      (blk_clean),
    .o_uncorr_inner   (uncorr_inner),
    .o_uncorr_outer   (uncorr_outer)
  );

  zf_inner u_inner (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (in_req_valid),
    .i_cw_valid(in_req_cw_valid),
    .i_tag     (in_req_tag),
    .i_syn     (in_req_syn),
    .o_valid   (in_res_valid),
    .o_cw_valid(in_res_cw_valid),
    .o_tag     (in_res_tag),
    .o_dec     (in_res_dec)
  );

  zf_outer u_outer (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_kes_valid    (kes_valid),
    .i_kes_cw_valid (kes_cw_valid),
    .i_kes_lane     (kes_lane),
    .i_kes_index    (kes_index),
    .i_kes_syn      (kes_syn),
    .i_kes_first    (kes_first),
    .i_kes_last     (kes_last),
    .i_commit_start (commit_start),
    .i_commit_lane  (commit_lane),
    .i_discard_valid(discard_valid),
    .i_discard_lane (discard_lane),
    .i_dec_hold     (1'b0),
    .o_dec_valid    (outer_dec_valid),
    .o_dec          (outer_dec),
    .o_done         (outer_done),
    .o_done_lane    (outer_done_lane),
    .o_chien_defer  (chien_defer)
  );

  zf_xupd u_xupd (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_in_valid       (in_res_valid),
    .i_in_cw_valid    (in_res_cw_valid),
    .i_in_tag         (in_res_tag),
    .i_in_dec         (in_res_dec),
    .i_out_dec_valid  (outer_dec_valid),
    .i_out_dec        (outer_dec),
    .i_out_done       (outer_done),
    .i_out_done_lane  (outer_done_lane),
    .i_lane_base      (lane_base),
    .i_lane_iter      (lane_iter),
    .i_half_start     (half_start),
    .i_half_inner     (half_inner),
    .o_in_clear_valid (in_clear_valid),
    .o_in_clear_lane  (in_clear_lane),
    .o_in_clear_cw    (in_clear_cw),
    .o_out_clear_valid(out_clear_valid),
    .o_out_clear_lane (out_clear_lane),
    .o_out_clear_cw   (out_clear_cw),
    .o_out_inc_valid  (out_inc_valid),
    .o_out_inc_lane   (out_inc_lane),
    .o_out_inc_index  (out_inc_index),
    .o_out_inc        (out_inc),
    .o_in_inc_valid   (in_inc_valid),
    .o_in_inc_lane    (in_inc_lane),
    .o_in_inc_index   (in_inc_index),
    .o_in_inc         (in_inc),
    .o_busy           (xupd_busy),
    .o_flip_valid     (flip_valid),
    .o_flip           (flip),
    .i_flip_ready     (flip_ready),
    .o_corr_iter      (corr_iter),
    .o_flip_defer     (flip_defer)
  );

  assign uncorr_evt = (uncorr_inner != '0) || (uncorr_outer != '0);

  // ==========================================================================
  // Internal errors
  // ==========================================================================

  assign int_err = '0;

  // ==========================================================================
  // Receive output and counters
  // ==========================================================================

  cnt_evt_t evt;

  always_comb begin
    evt               = '0;
    evt.corr_ones     = corr_ones;
    evt.corr_zeros    = corr_zeros;
    evt.corr_iter     = corr_iter;
    evt.uncorr_inner  = uncorr_inner;
    evt.uncorr_outer  = uncorr_outer;
    evt.chien_defer   = outer_done ? chien_defer : '0;
    evt.flip_defer    = flip_defer;
    evt.blk_decoded   = blk_decoded;
    evt.blk_undecoded = blk_undecoded;
    evt.blk_cut       = blk_cut;
    evt.blk_clean     = blk_clean;
  end

  zf_rx_out u_rx_out (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_in_valid   (align_valid),
    .i_in_tag     (align_tag),
    .i_rd_valid   (store_rd_valid),
    .i_rd_data    (store_rd_data),
    .o_rx_valid   (o_rx_valid),
    .o_rx_data    (o_rx_data),
    .o_rx_sof     (o_rx_sof),
    .o_rx_in_frame(o_rx_in_frame),
    .i_evt        (evt),
    .i_snapshot   (snapshot),
    .o_counters   (counters),
    .o_saturated  (saturated_evt)
  );

  // ==========================================================================
  // Transmit
  // ==========================================================================

  zf_tx u_tx (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_tx_valid),
    .i_data       (i_tx_data),
    .i_sof        (i_tx_sof),
    .i_scramble_en(scramble_en),
    .i_fec_en     (fec_en),
    .o_valid      (o_line_tx_valid),
    .o_data       (o_line_tx_data),
    .o_locked     (tx_locked),
    .o_sof_err_evt(tx_sof_err_evt)
  );

endmodule
