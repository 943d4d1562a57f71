// -----------------------------------------------------------------------------
// lhn_req_port.sv
// Requester port with credits, checks and egress buffers
// -----------------------------------------------------------------------------

module lhn_req_port
  import lhn_pkg::*;
#(
    parameter int EVENT_COUNT_WIDTH = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [PORT_ID_WIDTH-1:0] strap_port_id,
    input logic                     cfg_port_init_done,
    input logic [  STAMP_WIDTH-1:0] fab_port_stamp,

    // Requester link, inbound
    input  logic      rn_hn_req_valid,
    input  lhn_req_t  rn_hn_req,
    output logic      hn_rn_req_credit,
    input  logic      rn_hn_rsp_valid,
    input  lhn_rspi_t rn_hn_rsp,
    output logic      hn_rn_rsp_credit,
    input  logic      rn_hn_dat_valid,
    input  lhn_dat_t  rn_hn_dat,
    output logic      hn_rn_dat_credit,

    // Requester link, outbound
    output logic      hn_rn_snp_valid,
    output lhn_snp_t  hn_rn_snp,
    input  logic      rn_hn_snp_ready,
    output logic      hn_rn_rsp_valid,
    output lhn_rspo_t hn_rn_rsp,
    input  logic      rn_hn_rsp_ready,
    output logic      hn_rn_dat_valid,
    output lhn_dat_t  hn_rn_dat,
    input  logic      rn_hn_dat_ready,

    // Fabric, inbound classes
    output logic          [NUM_SLICES-1:0] port_fab_req_valid,
    output lhn_req_msg_t  [NUM_SLICES-1:0] port_fab_req,
    input  logic          [NUM_SLICES-1:0] fab_port_req_ready,
    output logic                           port_fab_rspi_valid,
    output lhn_rspi_msg_t                  port_fab_rspi,
    input  logic                           fab_port_rspi_ready,
    output logic                           port_fab_dati_valid,
    output lhn_dati_msg_t                  port_fab_dati,
    input  logic                           fab_port_dati_ready,

    // Fabric, outbound classes
    input  logic      fab_port_snp_valid,
    input  lhn_snp_t  fab_port_snp,
    output logic      port_fab_snp_ready,
    input  logic      fab_port_rspo_valid,
    input  lhn_rspo_t fab_port_rspo,
    output logic      port_fab_rspo_ready,
    input  logic      fab_port_dato_valid,
    input  lhn_dat_t  fab_port_dato,
    output logic      port_fab_dato_ready,

    // Protocol errors
    output lhn_ras_event_t                         port_cfg_event,
    output logic           [EVENT_COUNT_WIDTH-1:0] port_cfg_event_count
);

  // Library cell outputs that the port does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Protocol error causes
  // ---------------------------------------------------------------------------

  localparam logic [7:0] CauseNone = 8'h00;
  localparam logic [7:0] CauseBadOpcode = 8'h01;
  localparam logic [7:0] CauseReadOncePort = 8'h02;
  localparam logic [7:0] CauseBadAtomicOp = 8'h03;
  localparam logic [7:0] CauseAtomicAlign = 8'h04;
  localparam logic [7:0] CauseTxnIdReuse = 8'h05;
  localparam logic [7:0] CauseResendNoRetry = 8'h06;
  localparam logic [7:0] CauseDatUnexpected = 8'h07;
  localparam logic [7:0] CauseAckUnexpected = 8'h08;

  localparam logic [3:0] FirstIllegalOpcode = 4'hA;

  localparam int ReqFreeWidth = $clog2(REQ_CREDITS + 1);
  localparam int RspiFreeWidth = $clog2(RSPI_CREDITS + 1);
  localparam int DatiFreeWidth = $clog2(DATI_CREDITS + 1);

  typedef struct packed {
    lhn_rspo_t rsp;
    logic      local_error;
  } rspo_entry_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // REQ ingress and check
  logic                                         req_in_valid_q;
  lhn_req_t                                     req_in_q;
  logic             [          STAMP_WIDTH-1:0] req_in_stamp_q;
  logic                                         req_outstanding;
  logic                                         req_retried;
  logic                                         req_misaligned;
  logic             [                      7:0] req_cause;
  logic                                         req_legal;
  lhn_req_msg_t                                 req_msg;
  logic                                         pool_error_valid;
  logic             [         TXN_ID_WIDTH-1:0] pool_error_txn_id;
  logic                                         pool_error_ready;
  logic             [         ReqFreeWidth-1:0] pool_free_count;

  // RSP in ingress and check
  logic                                         rspi_in_valid_q;
  lhn_rspi_t                                    rspi_in_q;
  logic                                         rspi_is_ack;
  logic                                         rspi_ack_pending;
  logic                                         rspi_legal;
  logic                                         rspi_push;
  logic                                         rspi_drop;
  logic             [                      7:0] rspi_cause;
  lhn_rspi_msg_t                                rspi_msg;
  logic             [$bits(lhn_rspi_msg_t)-1:0] rspi_fifo_out;
  logic                                         rspi_pop;
  logic             [        RspiFreeWidth-1:0] rspi_free_count;

  // DAT in ingress and check
  logic                                         dati_in_valid_q;
  lhn_dat_t                                     dati_in_q;
  logic                                         dati_allowed;
  logic                                         dati_legal;
  logic                                         dati_push;
  logic                                         dati_drop;
  logic             [                      7:0] dati_cause;
  lhn_dati_msg_t                                dati_msg;
  logic             [$bits(lhn_dati_msg_t)-1:0] dati_fifo_out;
  logic                                         dati_pop;
  logic             [        DatiFreeWidth-1:0] dati_free_count;

  // SNP egress
  logic             [     $bits(lhn_snp_t)-1:0] snp_fifo_out;
  logic                                         snp_sent;
  logic                                         snp_sent_valid_q;
  logic             [           HTID_WIDTH-1:0] snp_sent_htid_q;
  logic                                         snp_sent_data_q;

  // RSP out merge and egress
  logic             [                      1:0] rspo_request;
  logic             [                      1:0] rspo_grant;
  logic                                         rspo_grant_valid;
  logic                                         rspo_grant_index;
  logic                                         rspo_fifo_in_ready;
  rspo_entry_t                                  rspo_local;
  rspo_entry_t                                  rspo_fabric;
  rspo_entry_t                                  rspo_fifo_in;
  logic             [  $bits(rspo_entry_t)-1:0] rspo_fifo_out;
  rspo_entry_t                                  rspo_head;
  logic                                         rspo_sent;
  logic                                         rspo_sent_valid_q;
  lhn_rspo_opcode_e                             rspo_sent_opcode_q;
  logic             [         TXN_ID_WIDTH-1:0] rspo_sent_txn_id_q;
  logic             [           HTID_WIDTH-1:0] rspo_sent_htid_q;

  // DAT out egress
  logic             [     $bits(lhn_dat_t)-1:0] dato_fifo_out;
  logic                                         dato_sent;
  logic                                         dato_sent_valid_q;
  logic             [         TXN_ID_WIDTH-1:0] dato_sent_txn_id_q;
  logic             [           HTID_WIDTH-1:0] dato_sent_htid_q;
  logic                                         dato_sent_beat_q;

  // Completion bookkeeping
  logic                                         rsp_txn_outstanding;
  lhn_opcode_e                                  rsp_txn_opcode;
  logic                                         dat_txn_outstanding;
  lhn_opcode_e                                  dat_txn_opcode;
  logic                                         rsp_is_eviction;
  logic                                         rsp_retry;
  logic                                         rsp_done;
  logic                                         rsp_ack;
  logic                                         rsp_wrgo;
  logic                                         dat_done;
  logic                                         dat_ack;

  // Protocol events
  lhn_ras_event_t                               event_d;
  lhn_ras_event_t                               event_q;
  logic             [    EVENT_COUNT_WIDTH-1:0] event_count_d;
  logic             [    EVENT_COUNT_WIDTH-1:0] event_count_q;

  // ---------------------------------------------------------------------------
  // REQ ingress
  // ---------------------------------------------------------------------------

  // The stamp is taken in the cycle the request is valid on the link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_in_valid_q <= 1'b0;
    end else begin
      req_in_valid_q <= rn_hn_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rn_hn_req_valid) begin
      req_in_q       <= rn_hn_req;
      req_in_stamp_q <= fab_port_stamp;
    end
  end

  // ---------------------------------------------------------------------------
  // REQ check
  // ---------------------------------------------------------------------------

  assign req_misaligned = (req_in_q.atomic_size == ATOMIC_SIZE_64) ? (req_in_q.addr[2:0] != '0)
                                                                   : (req_in_q.addr[1:0] != '0);

  always_comb begin
    req_cause = CauseNone;
    if (req_in_q.opcode >= FirstIllegalOpcode) begin
      req_cause = CauseBadOpcode;
    end else if (req_in_q.opcode == OP_READ_ONCE) begin
      req_cause = CauseReadOncePort;
    end else if ((req_in_q.opcode == OP_ATOMIC) && (req_in_q.atomic_op > ATOMIC_CAS)) begin
      req_cause = CauseBadAtomicOp;
    end else if ((req_in_q.opcode == OP_ATOMIC) && req_misaligned) begin
      req_cause = CauseAtomicAlign;
    end else if (req_in_q.resend && !(req_outstanding && req_retried)) begin
      req_cause = CauseResendNoRetry;
    end else if (!req_in_q.resend && req_outstanding) begin
      req_cause = CauseTxnIdReuse;
    end
  end

  assign req_legal        = req_cause == CauseNone;
  assign req_msg.req      = req_in_q;
  assign req_msg.src_port = strap_port_id;
  assign req_msg.stamp    = req_in_stamp_q;

  lhn_port_req_pool #(
      .SLOTS     (REQ_CREDITS),
      .ERROR_HEAD(1'b1)
  ) u_req_pool (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (req_in_valid_q),
      .in_ready          (),
      .in_msg            (req_msg),
      .in_error          (!req_legal),
      .pool_fab_req_valid(port_fab_req_valid),
      .pool_fab_req      (port_fab_req),
      .fab_pool_req_ready(fab_port_req_ready),
      .error_valid       (pool_error_valid),
      .error_txn_id      (pool_error_txn_id),
      .error_ready       (pool_error_ready),
      .free_count        (pool_free_count)
  );

  lhn_port_credit #(
      .CREDITS(REQ_CREDITS)
  ) u_req_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (cfg_port_init_done),
      .free_count(pool_free_count),
      .credit    (hn_rn_req_credit)
  );

  // ---------------------------------------------------------------------------
  // RSP in ingress and check
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rspi_in_valid_q <= 1'b0;
    end else begin
      rspi_in_valid_q <= rn_hn_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rn_hn_rsp_valid) begin
      rspi_in_q <= rn_hn_rsp;
    end
  end

  assign rspi_is_ack = rspi_in_q.opcode == RSPI_COMP_ACK;
  // Snoop responses go to the slice unchecked, and the slice judges them
  assign rspi_legal = !rspi_is_ack || rspi_ack_pending;
  assign rspi_push = rspi_in_valid_q && rspi_legal;
  assign rspi_drop = rspi_in_valid_q && !rspi_legal;
  assign rspi_cause = rspi_drop ? CauseAckUnexpected : CauseNone;

  assign rspi_msg.rsp = rspi_in_q;
  assign rspi_msg.src_port = strap_port_id;

  lhn_fifo #(
      .WIDTH($bits(lhn_rspi_msg_t)),
      .DEPTH(RSPI_CREDITS)
  ) u_rspi_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rspi_push),
      .in_ready (),
      .in_data  (rspi_msg),
      .out_valid(port_fab_rspi_valid),
      .out_ready(fab_port_rspi_ready),
      .out_data (rspi_fifo_out),
      .count    (),
      .full     (),
      .empty    ()
  );

  assign port_fab_rspi   = lhn_rspi_msg_t'(rspi_fifo_out);
  assign rspi_pop        = port_fab_rspi_valid && fab_port_rspi_ready;
  assign rspi_free_count = RspiFreeWidth'(rspi_pop) + RspiFreeWidth'(rspi_drop);

  lhn_port_credit #(
      .CREDITS(RSPI_CREDITS)
  ) u_rspi_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (cfg_port_init_done),
      .free_count(rspi_free_count),
      .credit    (hn_rn_rsp_credit)
  );

  // ---------------------------------------------------------------------------
  // DAT in ingress and check
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dati_in_valid_q <= 1'b0;
    end else begin
      dati_in_valid_q <= rn_hn_dat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rn_hn_dat_valid) begin
      dati_in_q <= rn_hn_dat;
    end
  end

  // Forwarded beats must name a requester port, or the fabric could not deliver them
  assign dati_legal = dati_allowed && (dati_in_q.opcode != DAT_READ)
                    && !((dati_in_q.opcode == DAT_FWD)
                         && (dati_in_q.tgt_port >= PORT_ID_WIDTH'(NUM_REQ_PORTS)));
  assign dati_push = dati_in_valid_q && dati_legal;
  assign dati_drop = dati_in_valid_q && !dati_legal;
  assign dati_cause = dati_drop ? CauseDatUnexpected : CauseNone;

  assign dati_msg.dat = dati_in_q;
  assign dati_msg.src_port = strap_port_id;

  // The head leaves an output register, because the fabric takes the beat
  // at the port's border
  lhn_fifo #(
      .WIDTH  ($bits(lhn_dati_msg_t)),
      .DEPTH  (DATI_CREDITS),
      .OUT_REG(1'b1)
  ) u_dati_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dati_push),
      .in_ready (),
      .in_data  (dati_msg),
      .out_valid(port_fab_dati_valid),
      .out_ready(fab_port_dati_ready),
      .out_data (dati_fifo_out),
      .count    (),
      .full     (),
      .empty    ()
  );

  assign port_fab_dati   = lhn_dati_msg_t'(dati_fifo_out);
  assign dati_pop        = port_fab_dati_valid && fab_port_dati_ready;
  assign dati_free_count = DatiFreeWidth'(dati_pop) + DatiFreeWidth'(dati_drop);

  lhn_port_credit #(
      .CREDITS(DATI_CREDITS)
  ) u_dati_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (cfg_port_init_done),
      .free_count(dati_free_count),
      .credit    (hn_rn_dat_credit)
  );

  // ---------------------------------------------------------------------------
  // SNP egress
  // ---------------------------------------------------------------------------

  lhn_fifo #(
      .WIDTH($bits(lhn_snp_t)),
      .DEPTH(SNP_EGRESS_DEPTH)
  ) u_snp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fab_port_snp_valid),
      .in_ready (port_fab_snp_ready),
      .in_data  (fab_port_snp),
      .out_valid(hn_rn_snp_valid),
      .out_ready(rn_hn_snp_ready),
      .out_data (snp_fifo_out),
      .count    (),
      .full     (),
      .empty    ()
  );

  assign hn_rn_snp                  = lhn_snp_t'(snp_fifo_out);
  assign snp_sent                   = hn_rn_snp_valid && rn_hn_snp_ready;

  // ---------------------------------------------------------------------------
  // RSP out merge and egress
  // ---------------------------------------------------------------------------

  assign rspo_local.rsp.opcode      = RSPO_ERROR;
  assign rspo_local.rsp.txn_id      = pool_error_txn_id;
  assign rspo_local.rsp.htid        = '0;
  assign rspo_local.rsp.state       = CS_I;
  assign rspo_local.rsp.slice       = '0;
  assign rspo_local.rsp.retry_class = CLASS_GENERAL;
  assign rspo_local.local_error     = 1'b1;
  assign rspo_fabric.rsp            = fab_port_rspo;
  assign rspo_fabric.local_error    = 1'b0;

  assign rspo_request               = {pool_error_valid, fab_port_rspo_valid};

  lhn_rr_arb #(
      .N(2)
  ) u_rspo_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rspo_request),
      .accept     (rspo_fifo_in_ready),
      .grant      (rspo_grant),
      .grant_valid(rspo_grant_valid),
      .grant_index(rspo_grant_index)
  );

  assign rspo_fifo_in        = rspo_grant_index ? rspo_local : rspo_fabric;
  assign port_fab_rspo_ready = rspo_grant[0] && rspo_fifo_in_ready;
  assign pool_error_ready    = rspo_grant[1] && rspo_fifo_in_ready;

  lhn_fifo #(
      .WIDTH($bits(rspo_entry_t)),
      .DEPTH(RSPO_EGRESS_DEPTH)
  ) u_rspo_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rspo_grant_valid),
      .in_ready (rspo_fifo_in_ready),
      .in_data  (rspo_fifo_in),
      .out_valid(hn_rn_rsp_valid),
      .out_ready(rn_hn_rsp_ready),
      .out_data (rspo_fifo_out),
      .count    (),
      .full     (),
      .empty    ()
  );

  assign rspo_head = rspo_entry_t'(rspo_fifo_out);
  assign hn_rn_rsp = rspo_head.rsp;
  assign rspo_sent = hn_rn_rsp_valid && rn_hn_rsp_ready && !rspo_head.local_error;

  // ---------------------------------------------------------------------------
  // DAT out egress
  // ---------------------------------------------------------------------------

  lhn_fifo #(
      .WIDTH($bits(lhn_dat_t)),
      .DEPTH(DATO_EGRESS_DEPTH)
  ) u_dato_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fab_port_dato_valid),
      .in_ready (port_fab_dato_ready),
      .in_data  (fab_port_dato),
      .out_valid(hn_rn_dat_valid),
      .out_ready(rn_hn_dat_ready),
      .out_data (dato_fifo_out),
      .count    (),
      .full     (),
      .empty    ()
  );

  assign hn_rn_dat = lhn_dat_t'(dato_fifo_out);
  assign dato_sent = hn_rn_dat_valid && rn_hn_dat_ready;

  // ---------------------------------------------------------------------------
  // Sent messages
  // ---------------------------------------------------------------------------

  // Outbound handshakes update the tables a cycle later. The requester's answer
  // to any of them is checked two cycles after it is sent, so none is missed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_sent_valid_q  <= 1'b0;
      rspo_sent_valid_q <= 1'b0;
      dato_sent_valid_q <= 1'b0;
    end else begin
      snp_sent_valid_q  <= snp_sent;
      rspo_sent_valid_q <= rspo_sent;
      dato_sent_valid_q <= dato_sent;
    end
  end

  always_ff @(posedge clk) begin
    if (snp_sent) begin
      snp_sent_htid_q <= hn_rn_snp.htid;
      snp_sent_data_q <= hn_rn_snp.opcode != SNP_INV;
    end
    if (rspo_sent) begin
      rspo_sent_opcode_q <= hn_rn_rsp.opcode;
      rspo_sent_txn_id_q <= hn_rn_rsp.txn_id;
      rspo_sent_htid_q   <= hn_rn_rsp.htid;
    end
    if (dato_sent) begin
      dato_sent_txn_id_q <= hn_rn_dat.txn_id;
      dato_sent_htid_q   <= hn_rn_dat.htid;
      dato_sent_beat_q   <= hn_rn_dat.beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion bookkeeping
  // ---------------------------------------------------------------------------

  assign rsp_is_eviction = (rsp_txn_opcode == OP_WB_DIRTY) || (rsp_txn_opcode == OP_WB_CLEAN)
                         || (rsp_txn_opcode == OP_EVICT);

  always_comb begin
    rsp_retry = 1'b0;
    rsp_done  = 1'b0;
    rsp_ack   = 1'b0;
    rsp_wrgo  = 1'b0;
    if (rspo_sent_valid_q && rsp_txn_outstanding) begin
      case (rspo_sent_opcode_q)
        RSPO_RETRY: begin
          rsp_retry = 1'b1;
        end
        RSPO_COMP: begin
          rsp_done = 1'b1;
          rsp_ack  = rsp_txn_opcode == OP_UPGRADE;
        end
        RSPO_COMP_FAIL: begin
          rsp_done = 1'b1;
          rsp_ack  = 1'b1;
        end
        RSPO_WR_GO: begin
          rsp_done = rsp_is_eviction;
          rsp_wrgo = 1'b1;
        end
        RSPO_ERROR: begin
          rsp_done = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // An atomic ends with its one old-value beat, a read with beat 1
  assign dat_done = dato_sent_valid_q && dat_txn_outstanding
                  && ((dat_txn_opcode == OP_ATOMIC) || dato_sent_beat_q);
  assign dat_ack = dat_done && (dat_txn_opcode != OP_ATOMIC);

  lhn_port_txn_table u_txn_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .accept_valid     (req_in_valid_q && req_legal),
      .accept_txn_id    (req_in_q.txn_id),
      .accept_opcode    (req_in_q.opcode),
      .accept_resend    (req_in_q.resend),
      .retry_valid      (rsp_retry),
      .retry_txn_id     (rspo_sent_txn_id_q),
      .rsp_done_valid   (rsp_done),
      .rsp_done_txn_id  (rspo_sent_txn_id_q),
      .dat_done_valid   (dat_done),
      .dat_done_txn_id  (dato_sent_txn_id_q),
      .check_txn_id     (req_in_q.txn_id),
      .check_outstanding(req_outstanding),
      .check_retried    (req_retried),
      .rsp_txn_id       (rspo_sent_txn_id_q),
      .rsp_outstanding  (rsp_txn_outstanding),
      .rsp_opcode       (rsp_txn_opcode),
      .dat_txn_id       (dato_sent_txn_id_q),
      .dat_outstanding  (dat_txn_outstanding),
      .dat_opcode       (dat_txn_opcode)
  );

  lhn_port_htid_table u_htid_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .snp_valid            (snp_sent_valid_q),
      .snp_htid             (snp_sent_htid_q),
      .snp_data             (snp_sent_data_q),
      .wrgo_valid           (rsp_wrgo),
      .wrgo_htid            (rspo_sent_htid_q),
      .wrgo_one_beat        (rsp_txn_opcode == OP_ATOMIC),
      .rsp_ack_valid        (rsp_ack),
      .rsp_ack_htid         (rspo_sent_htid_q),
      .dat_ack_valid        (dat_ack),
      .dat_ack_htid         (dato_sent_htid_q),
      .rspi_htid            (rspi_in_q.htid),
      .rspi_ack_pending     (rspi_ack_pending),
      .rspi_snp_resp_take   (rspi_push && !rspi_is_ack),
      .rspi_snp_resp_no_data(!rspi_in_q.data_to_home && !rspi_in_q.forwarded),
      .rspi_ack_take        (rspi_push && rspi_is_ack),
      .dati_htid            (dati_in_q.htid),
      .dati_allowed         (dati_allowed),
      .dati_take            (dati_push)
  );

  // ---------------------------------------------------------------------------
  // Protocol events
  // ---------------------------------------------------------------------------

  // The request error is captured ahead of the others because it has an address
  always_comb begin
    event_d           = '0;
    event_d.err_class = ERR_PROTOCOL;
    event_d.port      = strap_port_id;
    if (req_in_valid_q && !req_legal) begin
      event_d.valid    = 1'b1;
      event_d.syndrome = req_cause;
      event_d.addr     = req_in_q.addr;
      event_d.opcode   = req_in_q.opcode;
    end else if (rspi_drop) begin
      event_d.valid    = 1'b1;
      event_d.syndrome = rspi_cause;
    end else if (dati_drop) begin
      event_d.valid    = 1'b1;
      event_d.syndrome = dati_cause;
    end
  end

  assign event_count_d = EVENT_COUNT_WIDTH'(req_in_valid_q && !req_legal)
                       + EVENT_COUNT_WIDTH'(rspi_drop) + EVENT_COUNT_WIDTH'(dati_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q       <= '0;
      event_count_q <= '0;
    end else begin
      event_q       <= event_d;
      event_count_q <= event_count_d;
    end
  end

  assign port_cfg_event       = event_q;
  assign port_cfg_event_count = event_count_q;

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
