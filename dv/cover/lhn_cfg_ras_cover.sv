// -----------------------------------------------------------------------------
// lhn_cfg_ras_cover.sv
// Register, error class and protocol cause cover points
// -----------------------------------------------------------------------------

// Whole event records are bound, and each cover point reads a few fields of them
/* verilator lint_off UNUSEDSIGNAL */
module lhn_cfg_ras_cover
  import lhn_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     apb_done,
    input logic                                                     apb_hn_pwrite,
    input logic           [APB_ADDR_WIDTH-1:0]                      apb_hn_paddr,
    input logic           [APB_DATA_WIDTH-1:0]                      apb_hn_pwdata,
    input logic                                                     hn_apb_pslverr,
    input logic                                                     maint_busy,
    input logic           [    NUM_SLICES-1:0]                      init_done_q,
    input logic           [   NUM_ERR_CLASSES:0]                    status_set,
    input logic           [   NUM_ERR_CLASSES:0]                    status_clear,
    input lhn_ras_event_t [    NUM_SLICES-1:0][SLICE_EVT_SOURCES-1:0] slc_cfg_event,
    input lhn_ras_event_t [     NUM_PORTS-1:0]                      port_cfg_event,
    input logic           [    NUM_SLICES-1:0]                      inj_pending_q,
    input logic           [    NUM_SLICES-1:0]                      inj_done_q,
    input logic                                                     inj_done_stale
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned CauseCount = 14;
  localparam int unsigned MaintStartBit = 4;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------

  logic read_done;
  logic write_done;
  logic error_done;
  logic maint_register;
  logic maint_start;

  assign read_done      = apb_done && !apb_hn_pwrite && !hn_apb_pslverr;
  assign write_done     = apb_done && apb_hn_pwrite && !hn_apb_pslverr;
  assign error_done     = apb_done && hn_apb_pslverr;
  assign maint_register = apb_hn_paddr inside {REG_MAINT_CTRL, REG_MAINT_BASE_LO, REG_MAINT_BASE_HI,
                                               REG_MAINT_LIM_LO, REG_MAINT_LIM_HI};
  assign maint_start    = apb_hn_pwrite && (apb_hn_paddr == REG_MAINT_CTRL)
                          && apb_hn_pwdata[MaintStartBit];

  c_read_id: cover property (read_done && apb_hn_paddr == REG_ID);
  c_read_build: cover property (read_done && apb_hn_paddr == REG_BUILD);
  c_read_ctrl: cover property (read_done && apb_hn_paddr == REG_CTRL);
  c_read_init_status: cover property (read_done && apb_hn_paddr == REG_INIT_STATUS);
  c_read_err_status: cover property (read_done && apb_hn_paddr == REG_ERR_STATUS);
  c_read_irq_enable: cover property (read_done && apb_hn_paddr == REG_IRQ_ENABLE);
  c_read_irq_status: cover property (read_done && apb_hn_paddr == REG_IRQ_STATUS);
  c_read_inj_ctrl: cover property (read_done && apb_hn_paddr == REG_INJ_CTRL);
  c_read_maint_ctrl: cover property (read_done && apb_hn_paddr == REG_MAINT_CTRL);
  c_read_maint_status: cover property (read_done && apb_hn_paddr == REG_MAINT_STATUS);
  c_read_maint_base_lo: cover property (read_done && apb_hn_paddr == REG_MAINT_BASE_LO);
  c_read_maint_base_hi: cover property (read_done && apb_hn_paddr == REG_MAINT_BASE_HI);
  c_read_maint_lim_lo: cover property (read_done && apb_hn_paddr == REG_MAINT_LIM_LO);
  c_read_maint_lim_hi: cover property (read_done && apb_hn_paddr == REG_MAINT_LIM_HI);
  c_write_id: cover property (write_done && apb_hn_paddr == REG_ID);
  c_write_build: cover property (write_done && apb_hn_paddr == REG_BUILD);
  c_write_ctrl: cover property (write_done && apb_hn_paddr == REG_CTRL);
  c_write_init_status: cover property (write_done && apb_hn_paddr == REG_INIT_STATUS);
  c_write_err_status: cover property (write_done && apb_hn_paddr == REG_ERR_STATUS);
  c_write_irq_enable: cover property (write_done && apb_hn_paddr == REG_IRQ_ENABLE);
  c_write_irq_status: cover property (write_done && apb_hn_paddr == REG_IRQ_STATUS);
  c_write_inj_ctrl: cover property (write_done && apb_hn_paddr == REG_INJ_CTRL);
  c_write_maint_ctrl: cover property (write_done && apb_hn_paddr == REG_MAINT_CTRL);
  c_write_maint_status: cover property (write_done && apb_hn_paddr == REG_MAINT_STATUS);
  c_write_maint_base_lo: cover property (write_done && apb_hn_paddr == REG_MAINT_BASE_LO);
  c_write_maint_base_hi: cover property (write_done && apb_hn_paddr == REG_MAINT_BASE_HI);
  c_write_maint_lim_lo: cover property (write_done && apb_hn_paddr == REG_MAINT_LIM_LO);
  c_write_maint_lim_hi: cover property (write_done && apb_hn_paddr == REG_MAINT_LIM_HI);
  c_read_err_count: cover property (read_done && apb_hn_paddr[11:6] == REG_ERR_COUNT[11:6]);
  c_write_err_count: cover property (write_done && apb_hn_paddr[11:6] == REG_ERR_COUNT[11:6]);
  c_read_proto_count: cover property (read_done && apb_hn_paddr[11:7] == REG_PROTO_COUNT[11:7]);
  c_write_proto_count: cover property (write_done && apb_hn_paddr[11:7] == REG_PROTO_COUNT[11:7]);
  c_read_capture_addr_lo: cover property (read_done && apb_hn_paddr[11:8] == REG_CAPTURE[11:8]
                                          && apb_hn_paddr[3:0] == REG_CAPTURE_ADDR_LO);
  c_read_capture_addr_hi: cover property (read_done && apb_hn_paddr[11:8] == REG_CAPTURE[11:8]
                                          && apb_hn_paddr[3:0] == REG_CAPTURE_ADDR_HI);
  c_read_capture_loc: cover property (read_done && apb_hn_paddr[11:8] == REG_CAPTURE[11:8]
                                      && apb_hn_paddr[3:0] == REG_CAPTURE_LOC);
  c_read_capture_info: cover property (read_done && apb_hn_paddr[11:8] == REG_CAPTURE[11:8]
                                       && apb_hn_paddr[3:0] == REG_CAPTURE_INFO);
  c_write_capture: cover property (write_done && apb_hn_paddr[11:8] == REG_CAPTURE[11:8]);

  // ---------------------------------------------------------------------------
  // PSLVERR cases
  // ---------------------------------------------------------------------------

  c_pslverr_unaligned: cover property (error_done && apb_hn_paddr[1:0] != 2'd0);
  c_pslverr_unmapped: cover property (error_done && apb_hn_paddr[1:0] == 2'd0
                                      && !(apb_hn_pwrite && (maint_register
                                                             || apb_hn_paddr == REG_INJ_CTRL)));
  c_pslverr_inj_reserved_array: cover property (error_done && apb_hn_pwrite
                                                && apb_hn_paddr == REG_INJ_CTRL);
  c_pslverr_maint_reserved_op: cover property (error_done && maint_start && !maint_busy
                                               && apb_hn_pwdata[1:0] == 2'd3);
  c_pslverr_maint_before_init: cover property (error_done && maint_start && !maint_busy
                                               && apb_hn_pwdata[1:0] != 2'd3 && !(&init_done_q));
  c_pslverr_maint_busy: cover property (error_done && apb_hn_pwrite && maint_register && maint_busy);

  // ---------------------------------------------------------------------------
  // Error classes and protocol causes
  // ---------------------------------------------------------------------------

  logic [NUM_ERR_CLASSES-1:0] class_seen;
  logic [     CauseCount-1:0] cause_seen;

  always_comb begin
    class_seen = '0;
    cause_seen = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int source = 0; source < SLICE_EVT_SOURCES; source++) begin
        if (slc_cfg_event[slice][source].valid) begin
          class_seen[slc_cfg_event[slice][source].err_class] = 1'b1;
          if ((slc_cfg_event[slice][source].err_class == ERR_PROTOCOL)
              && (32'(slc_cfg_event[slice][source].syndrome) < CauseCount)) begin
            cause_seen[slc_cfg_event[slice][source].syndrome[3:0]] = 1'b1;
          end
        end
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_cfg_event[port].valid) begin
        class_seen[port_cfg_event[port].err_class] = 1'b1;
        if ((port_cfg_event[port].err_class == ERR_PROTOCOL)
            && (32'(port_cfg_event[port].syndrome) < CauseCount)) begin
          cause_seen[port_cfg_event[port].syndrome[3:0]] = 1'b1;
        end
      end
    end
  end

  c_class_sf_corr: cover property (class_seen[ERR_SF_CORR]);
  c_class_sf_uncorr: cover property (class_seen[ERR_SF_UNCORR]);
  c_class_tag_corr: cover property (class_seen[ERR_TAG_CORR]);
  c_class_tag_uncorr: cover property (class_seen[ERR_TAG_UNCORR]);
  c_class_data_corr: cover property (class_seen[ERR_DATA_CORR]);
  c_class_data_uncorr: cover property (class_seen[ERR_DATA_UNCORR]);
  c_class_mem_read: cover property (class_seen[ERR_MEM_READ]);
  c_class_mem_write: cover property (class_seen[ERR_MEM_WRITE]);
  c_class_poison_wr: cover property (class_seen[ERR_POISON_WR]);
  c_class_protocol: cover property (class_seen[ERR_PROTOCOL]);
  c_cause_bad_opcode: cover property (cause_seen[CAUSE_BAD_OPCODE[3:0]]);
  c_cause_read_once_port: cover property (cause_seen[CAUSE_READ_ONCE_PORT[3:0]]);
  c_cause_bad_atomic_op: cover property (cause_seen[CAUSE_BAD_ATOMIC_OP[3:0]]);
  c_cause_atomic_align: cover property (cause_seen[CAUSE_ATOMIC_ALIGN[3:0]]);
  c_cause_txn_id_reuse: cover property (cause_seen[CAUSE_TXN_ID_REUSE[3:0]]);
  c_cause_resend_no_retry: cover property (cause_seen[CAUSE_RESEND_NO_RETRY[3:0]]);
  c_cause_dat_unexpected: cover property (cause_seen[CAUSE_DAT_UNEXPECTED[3:0]]);
  c_cause_ack_unexpected: cover property (cause_seen[CAUSE_ACK_UNEXPECTED[3:0]]);
  c_cause_read_from_owner: cover property (cause_seen[CAUSE_READ_FROM_OWNER[3:0]]);
  c_cause_fwd_no_data: cover property (cause_seen[CAUSE_FWD_NO_DATA[3:0]]);
  c_cause_snp_resp_unexp: cover property (cause_seen[CAUSE_SNP_RESP_UNEXP[3:0]]);
  c_cause_io_bad_burst: cover property (cause_seen[CAUSE_IO_BAD_BURST[3:0]]);
  c_cause_bad_state: cover property (cause_seen[CAUSE_BAD_STATE[3:0]]);

  // A class event in the cycle that clears its status bit
  c_capture_in_clearing_cycle: cover property (|(status_set[NUM_ERR_CLASSES-1:0]
                                                 & status_clear[NUM_ERR_CLASSES-1:0]));

  // ---------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------

  c_inj_done_after_arming: cover property (inj_done_stale && ((inj_done_q & inj_pending_q) != '0));

endmodule

bind lhn_cfg_ras lhn_cfg_ras_cover u_lhn_cfg_ras_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_done      (apb_done),
    .apb_hn_pwrite (apb_hn_pwrite),
    .apb_hn_paddr  (apb_hn_paddr),
    .apb_hn_pwdata (apb_hn_pwdata),
    .hn_apb_pslverr(hn_apb_pslverr),
    .maint_busy    (maint_busy),
    .init_done_q   (init_done_q),
    .status_set    (status_set),
    .status_clear  (status_clear),
    .slc_cfg_event (slc_cfg_event),
    .port_cfg_event(port_cfg_event),
    .inj_pending_q (inj_pending_q),
    .inj_done_q    (inj_done_q),
    .inj_done_stale(inj_done_stale)
);
