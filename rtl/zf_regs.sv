// ============================================================================
// zf_regs.sv
// APB registers, configuration, status and interrupts
// ============================================================================

module zf_regs
  import zf_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [          31:0] i_pwdata,
  output logic [          31:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,

  output dec_cfg_t        o_dec_cfg,
  output logic            o_descramble_en,
  output logic            o_scramble_en,
  output logic            o_fec_en,
  output logic     [15:0] o_lof_time,

  input logic i_in_frame,
  input logic i_oof,
  input logic i_lof,
  input logic i_mfas_lock,
  input logic i_tx_locked,

  input logic i_oof_evt,
  input logic i_lof_evt,
  input logic i_relock_evt,
  input logic i_tx_sof_err_evt,
  input logic     i_uncorr_evt,
  input logic     i_saturated_evt,
  input int_err_t i_int_err,

  output logic                     o_snapshot,
  input  logic [CNT_NUM-1:0][31:0] i_counters,

  output logic o_irq
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  // verilog_format: off
  localparam logic [APB_ADDR_W-1:0] ADDR_ID         = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOF_TIME   = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS     = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_SNAPSHOT   = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_ERROR  = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER    = 12'h100;

  localparam logic [31:0] ID_VALUE           = 32'h5A46_0100;
  localparam logic [15:0] LOF_TIME_RESET     = 16'd2569;
  localparam logic [31:0] CTRL_RESET         = {25'd0, 3'b111, 3'(MAX_ITER), 1'b1};
  localparam logic [31:0] STATUS_RESET       = 32'h0000_0002;
  localparam int          IRQ_BITS           = 7;
  localparam int          INT_ERROR_BITS     = $bits(int_err_t);
  localparam int          COUNTER_INDEX_W    = $clog2(CNT_NUM);

  localparam int IRQ_OOF         = 0;
  localparam int IRQ_LOF         = 1;
  localparam int IRQ_RELOCK      = 2;
  localparam int IRQ_TX_SOF_ERR  = 3;
  localparam int IRQ_UNCORR      = 4;
  localparam int IRQ_SATURATED   = 5;
  localparam int IRQ_INT_ERROR   = 6;
  // verilog_format: on

  // ==========================================================================
  // Address decode
  // ==========================================================================

  logic                       access_phase;
  logic                       addr_counter;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic                       addr_readable;
  logic                       addr_writable;
  logic                       access_error;
  logic                       write_ok;

  assign access_phase = i_psel && i_penable;
  assign addr_counter  = (i_paddr[APB_ADDR_W-1:8] == ADDR_COUNTER[APB_ADDR_W-1:8])
                         && (i_paddr[7:2] < 6'(CNT_NUM)) && (i_paddr[1:0] == 2'b00);
  assign counter_index = i_paddr[2+:COUNTER_INDEX_W];

  always_comb begin
    case (i_paddr)
      ADDR_ID, ADDR_STATUS: begin
        addr_readable = 1'b1;
        addr_writable = 1'b0;
      end
      ADDR_CTRL, ADDR_LOF_TIME, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_INT_ERROR: begin
        addr_readable = 1'b1;
        addr_writable = 1'b1;
      end
      ADDR_SNAPSHOT: begin
        addr_readable = 1'b0;
        addr_writable = 1'b1;
      end
      default: begin
        addr_readable = addr_counter;
        addr_writable = 1'b0;
      end
    endcase
  end

  assign access_error = i_pwrite ? !addr_writable : !addr_readable;
  assign write_ok     = access_phase && i_pwrite && addr_writable && i_rst_n;

  // No wait states; every access during reset ends in an error response
  assign o_pready     = 1'b1;
  assign o_pslverr    = access_phase && (access_error || !i_rst_n);

  // ==========================================================================
  // Configuration
  // ==========================================================================

  dec_cfg_t        dec_cfg_r;
  logic            descramble_en_r;
  logic            scramble_en_r;
  logic            fec_en_r;
  logic     [15:0] lof_time_r;
  iter_t           iterations_written;

  always_comb begin
    iterations_written = i_pwdata[3:1];
    if (iterations_written == 3'd0) iterations_written = 3'd1;
    if (iterations_written == 3'd7) iterations_written = 3'(MAX_ITER);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_cfg_r.decode_en  <= 1'b1;
      dec_cfg_r.iterations <= 3'(MAX_ITER);
      descramble_en_r      <= 1'b1;
      scramble_en_r        <= 1'b1;
      fec_en_r             <= 1'b1;
      lof_time_r           <= LOF_TIME_RESET;
    end else if (write_ok) begin
      if (i_paddr == ADDR_CTRL) begin
        dec_cfg_r.decode_en  <= i_pwdata[0];
        dec_cfg_r.iterations <= iterations_written;
        descramble_en_r      <= i_pwdata[4];
        scramble_en_r        <= i_pwdata[5];
        fec_en_r             <= i_pwdata[6];
      end
      if (i_paddr == ADDR_LOF_TIME) lof_time_r <= i_pwdata[15:0];
    end
  end

  assign o_dec_cfg       = dec_cfg_r;
  assign o_descramble_en = descramble_en_r;
  assign o_scramble_en   = scramble_en_r;
  assign o_fec_en        = fec_en_r;
  assign o_lof_time      = lof_time_r;

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_status_nxt;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic [IRQ_BITS-1:0] irq_events;
  logic [IRQ_BITS-1:0] irq_clear;
  logic                irq_r;

  always_comb begin
    irq_events                 = '0;
    irq_events[IRQ_OOF]        = i_oof_evt;
    irq_events[IRQ_LOF]        = i_lof_evt;
    irq_events[IRQ_RELOCK]     = i_relock_evt;
    irq_events[IRQ_TX_SOF_ERR] = i_tx_sof_err_evt;
    irq_events[IRQ_UNCORR]     = i_uncorr_evt;
    irq_events[IRQ_SATURATED]  = i_saturated_evt;
    irq_events[IRQ_INT_ERROR]  = i_int_err != '0;
  end
  assign irq_clear      = (write_ok && i_paddr == ADDR_IRQ_STATUS) ? i_pwdata[IRQ_BITS-1:0] : '0;

  // An event in the cycle of a clear stays set
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_events;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      if (write_ok && i_paddr == ADDR_IRQ_ENABLE) irq_enable_r <= i_pwdata[IRQ_BITS-1:0];
      irq_r <= |(irq_status_nxt & irq_enable_r);
    end
  end

  assign o_irq      = irq_r;

  // ==========================================================================
  // Internal errors
  // ==========================================================================

  logic [INT_ERROR_BITS-1:0] int_error_r;
  logic [INT_ERROR_BITS-1:0] int_error_clear;

  assign int_error_clear = (write_ok && i_paddr == ADDR_INT_ERROR) ? i_pwdata[INT_ERROR_BITS-1:0] : '0;

  // An event in the cycle of a clear stays set, as for the interrupt causes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_error_r <= '0;
    end else begin
      int_error_r <= (int_error_r & ~int_error_clear) | i_int_err;
    end
  end

  // ==========================================================================
  // Snapshot request
  // ==========================================================================

  // Taken straight from the write so that the counters are copied in time for
  // a read in the very next transfer.
  assign o_snapshot = write_ok && (i_paddr == ADDR_SNAPSHOT) && i_pwdata[0];

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [31:0] read_value;

  always_comb begin
    read_value = '0;
    case (i_paddr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_CTRL:
      read_value = {
        25'd0, fec_en_r, scramble_en_r, descramble_en_r, dec_cfg_r.iterations, dec_cfg_r.decode_en
      };
      ADDR_LOF_TIME: read_value = {16'd0, lof_time_r};
      ADDR_STATUS: read_value = {27'd0, i_tx_locked, i_mfas_lock, i_lof, i_oof, i_in_frame};
      ADDR_IRQ_STATUS: read_value = {{(32 - IRQ_BITS) {1'b0}}, irq_status_r};
      ADDR_IRQ_ENABLE: read_value = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_r};
      ADDR_INT_ERROR: read_value = {{(32 - INT_ERROR_BITS) {1'b0}}, int_error_r};
      default: read_value = addr_counter ? i_counters[counter_index] : '0;
    endcase
  end

  // Value after reset, for a read set up in the last cycle of reset
  logic [31:0] reset_value;

  always_comb begin
    reset_value = '0;
    case (i_paddr)
      ADDR_ID:       reset_value = ID_VALUE;
      ADDR_CTRL:     reset_value = CTRL_RESET;
      ADDR_LOF_TIME: reset_value = {16'd0, LOF_TIME_RESET};
      ADDR_STATUS:   reset_value = STATUS_RESET;
      default:       reset_value = '0;
    endcase
  end

  logic [31:0] prdata_r;

  // Captured in the setup phase and held, so the access phase sees a stable
  // value. The capture ranks above the reset load because an access phase in
  // the first cycle after reset is taken normally, and a setup phase in reset
  // takes the reset values, which the registers hold from the next edge on.
  always_ff @(posedge i_clk) begin
    if (i_psel && !i_penable && !i_pwrite) begin
      prdata_r <= i_rst_n ? read_value : reset_value;
    end else if (!i_rst_n) begin
      prdata_r <= '0;
    end
  end

  assign o_prdata = prdata_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // APB protocol: the access phase follows a setup phase with a stable address
  property p_apb_setup_before_access;
    @(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable && $past(
      i_rst_n
    )) |-> $past(
      i_psel && !i_penable
    ) && $stable(
      i_paddr
    ) && $stable(
      i_pwrite
    );
  endproperty
  a_apb_setup_before_access :
  assert property (p_apb_setup_before_access);

  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
    i_rst_n
  ) |-> o_irq == $past(
    |(irq_status_nxt & irq_enable_r)
  ));

  // A cause is held until cleared, and only an event sets it
  a_int_error_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
    i_rst_n
  ) |-> ((($past(
    int_error_r
  ) & ~$past(
    int_error_clear
  )) | $past(
    i_int_err
  )) & ~int_error_r) == '0);

  a_int_error_set_by_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
    i_rst_n
  ) |-> (int_error_r & ~($past(
    int_error_r
  ) | $past(
    i_int_err
  ))) == '0);

  a_int_error_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (i_int_err != '0) |=> irq_status_r[IRQ_INT_ERROR]);

  a_iterations_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_cfg_r.iterations inside {[3'd1 : 3'(MAX_ITER)]});
`endif

endmodule
