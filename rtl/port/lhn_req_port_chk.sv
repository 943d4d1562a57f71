// -----------------------------------------------------------------------------
// lhn_req_port_chk.sv
// Bound assertions for lhn_req_port
// -----------------------------------------------------------------------------

module lhn_req_port_chk
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_port_init_done,

    // Requester link
    input logic      rn_hn_req_valid,
    input logic      hn_rn_req_credit,
    input logic      rn_hn_rsp_valid,
    input logic      hn_rn_rsp_credit,
    input logic      rn_hn_dat_valid,
    input logic      hn_rn_dat_credit,
    input logic      hn_rn_snp_valid,
    input lhn_snp_t  hn_rn_snp,
    input logic      rn_hn_snp_ready,
    input logic      hn_rn_rsp_valid,
    input lhn_rspo_t hn_rn_rsp,
    input logic      rn_hn_rsp_ready,
    input logic      hn_rn_dat_valid,
    input lhn_dat_t  hn_rn_dat,
    input logic      rn_hn_dat_ready,

    // Fabric
    input logic          [NUM_SLICES-1:0] port_fab_req_valid,
    input logic          [NUM_SLICES-1:0] fab_port_req_ready,
    input logic                           port_fab_rspi_valid,
    input lhn_rspi_msg_t                  port_fab_rspi,
    input logic                           fab_port_rspi_ready,
    input logic                           port_fab_dati_valid,
    input lhn_dati_msg_t                  port_fab_dati,
    input logic                           fab_port_dati_ready,

    // Internal
    input logic                             req_in_valid_q,
    input logic                             req_legal,
    input logic [$clog2(REQ_CREDITS+1)-1:0] pool_free_count,
    input logic                             rspi_push,
    input logic                             rspi_pop,
    input logic                             rspi_drop,
    input logic                             dati_push,
    input logic                             dati_pop,
    input logic                             dati_drop
);

  localparam int CountWidth = 4;

  // Credits held by the requester and entries held by the port
  logic [CountWidth-1:0] req_credits_q;
  logic [CountWidth-1:0] rspi_credits_q;
  logic [CountWidth-1:0] dati_credits_q;
  logic [CountWidth-1:0] req_used_q;
  logic [CountWidth-1:0] rspi_used_q;
  logic [CountWidth-1:0] dati_used_q;
  logic                  init_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credits_q  <= '0;
      rspi_credits_q <= '0;
      dati_credits_q <= '0;
      req_used_q     <= '0;
      rspi_used_q    <= '0;
      dati_used_q    <= '0;
      init_seen_q    <= 1'b0;
    end else begin
      req_credits_q <= req_credits_q + CountWidth'(hn_rn_req_credit) - CountWidth'(rn_hn_req_valid);
      rspi_credits_q <= rspi_credits_q + CountWidth'(hn_rn_rsp_credit)
                      - CountWidth'(rn_hn_rsp_valid);
      dati_credits_q <= dati_credits_q + CountWidth'(hn_rn_dat_credit)
                      - CountWidth'(rn_hn_dat_valid);
      req_used_q <= req_used_q + CountWidth'(rn_hn_req_valid) - CountWidth'(pool_free_count);
      rspi_used_q    <= rspi_used_q + CountWidth'(rn_hn_rsp_valid)
                      - CountWidth'(rspi_pop) - CountWidth'(rspi_drop);
      dati_used_q    <= dati_used_q + CountWidth'(rn_hn_dat_valid)
                      - CountWidth'(dati_pop) - CountWidth'(dati_drop);
      if (cfg_port_init_done) begin
        init_seen_q <= 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  a_req_sent_with_credit :
  assert property (rn_hn_req_valid |-> req_credits_q != '0)
  else $error("requester sent REQ without a credit");

  a_rspi_sent_with_credit :
  assert property (rn_hn_rsp_valid |-> rspi_credits_q != '0)
  else $error("requester sent RSP without a credit");

  a_dati_sent_with_credit :
  assert property (rn_hn_dat_valid |-> dati_credits_q != '0)
  else $error("requester sent DAT without a credit");

  a_req_credit_bound :
  assert property (req_credits_q + req_used_q <= CountWidth'(REQ_CREDITS))
  else $error("REQ credits %0d and entries %0d exceed %0d", req_credits_q, req_used_q, REQ_CREDITS);

  a_rspi_credit_bound :
  assert property (rspi_credits_q + rspi_used_q <= CountWidth'(RSPI_CREDITS))
  else
    $error(
        "RSP in credits %0d and entries %0d exceed %0d", rspi_credits_q, rspi_used_q, RSPI_CREDITS
    );

  a_dati_credit_bound :
  assert property (dati_credits_q + dati_used_q <= CountWidth'(DATI_CREDITS))
  else
    $error(
        "DAT in credits %0d and entries %0d exceed %0d", dati_credits_q, dati_used_q, DATI_CREDITS
    );

  a_no_credit_before_init :
  assert property (!init_seen_q |-> !hn_rn_req_credit && !hn_rn_rsp_credit && !hn_rn_dat_credit)
  else $error("credit returned before every slice initialized");

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------

  a_rspi_room :
  assert property (rspi_push |-> rspi_used_q <= CountWidth'(RSPI_CREDITS))
  else $error("RSP in queue overflow");

  a_dati_room :
  assert property (dati_push |-> dati_used_q <= CountWidth'(DATI_CREDITS))
  else $error("DAT in queue overflow");

  a_rspi_stable :
  assert property (port_fab_rspi_valid && !fab_port_rspi_ready |=> port_fab_rspi_valid && $stable(
      port_fab_rspi
  ))
  else $error("RSP in to the fabric changed while stalled");

  a_dati_stable :
  assert property (port_fab_dati_valid && !fab_port_dati_ready |=> port_fab_dati_valid && $stable(
      port_fab_dati
  ))
  else $error("DAT in to the fabric changed while stalled");

  a_no_req_before_init :
  assert property (!init_seen_q |-> port_fab_req_valid == '0)
  else $error("request reached the fabric before initialization");

  // ---------------------------------------------------------------------------
  // Egress
  // ---------------------------------------------------------------------------

  a_snp_stable :
  assert property (hn_rn_snp_valid && !rn_hn_snp_ready |=> hn_rn_snp_valid && $stable(hn_rn_snp))
  else $error("SNP changed while stalled");

  a_rspo_stable :
  assert property (hn_rn_rsp_valid && !rn_hn_rsp_ready |=> hn_rn_rsp_valid && $stable(hn_rn_rsp))
  else $error("RSP out changed while stalled");

  a_dato_stable :
  assert property (hn_rn_dat_valid && !rn_hn_dat_ready |=> hn_rn_dat_valid && $stable(hn_rn_dat))
  else $error("DAT out changed while stalled");

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  a_fwd_target :
  assert property (port_fab_dati_valid && (port_fab_dati.dat.opcode == DAT_FWD)
                   |-> port_fab_dati.dat.tgt_port < PORT_ID_WIDTH'(NUM_REQ_PORTS))
  else $error("forwarded beat names port %0d", port_fab_dati.dat.tgt_port);

  c_illegal_request :
  cover property (req_in_valid_q && !req_legal);

  c_request_all_slices :
  cover property (&(port_fab_req_valid & fab_port_req_ready));

endmodule

bind lhn_req_port lhn_req_port_chk u_lhn_req_port_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_port_init_done (cfg_port_init_done),
    .rn_hn_req_valid    (rn_hn_req_valid),
    .hn_rn_req_credit   (hn_rn_req_credit),
    .rn_hn_rsp_valid    (rn_hn_rsp_valid),
    .hn_rn_rsp_credit   (hn_rn_rsp_credit),
    .rn_hn_dat_valid    (rn_hn_dat_valid),
    .hn_rn_dat_credit   (hn_rn_dat_credit),
    .hn_rn_snp_valid    (hn_rn_snp_valid),
    .hn_rn_snp          (hn_rn_snp),
    .rn_hn_snp_ready    (rn_hn_snp_ready),
    .hn_rn_rsp_valid    (hn_rn_rsp_valid),
    .hn_rn_rsp          (hn_rn_rsp),
    .rn_hn_rsp_ready    (rn_hn_rsp_ready),
    .hn_rn_dat_valid    (hn_rn_dat_valid),
    .hn_rn_dat          (hn_rn_dat),
    .rn_hn_dat_ready    (rn_hn_dat_ready),
    .port_fab_req_valid (port_fab_req_valid),
    .fab_port_req_ready (fab_port_req_ready),
    .port_fab_rspi_valid(port_fab_rspi_valid),
    .port_fab_rspi      (port_fab_rspi),
    .fab_port_rspi_ready(fab_port_rspi_ready),
    .port_fab_dati_valid(port_fab_dati_valid),
    .port_fab_dati      (port_fab_dati),
    .fab_port_dati_ready(fab_port_dati_ready),
    .req_in_valid_q     (req_in_valid_q),
    .req_legal          (req_legal),
    .pool_free_count    (pool_free_count),
    .rspi_push          (rspi_push),
    .rspi_pop           (rspi_pop),
    .rspi_drop          (rspi_drop),
    .dati_push          (dati_push),
    .dati_pop           (dati_pop),
    .dati_drop          (dati_drop)
);
