// -----------------------------------------------------------------------------
// lhn_port_htid_table.sv
// Expected data beats and acknowledgments per HTID
// -----------------------------------------------------------------------------

module lhn_port_htid_table
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Snoop sent to the requester
    input logic                  snp_valid,
    input logic [HTID_WIDTH-1:0] snp_htid,
    input logic                  snp_data,

    // WR_GO sent to the requester
    input logic                  wrgo_valid,
    input logic [HTID_WIDTH-1:0] wrgo_htid,
    input logic                  wrgo_one_beat,

    // Completions that the requester acknowledges
    input logic                  rsp_ack_valid,
    input logic [HTID_WIDTH-1:0] rsp_ack_htid,
    input logic                  dat_ack_valid,
    input logic [HTID_WIDTH-1:0] dat_ack_htid,

    // RSP in check
    input  logic [HTID_WIDTH-1:0] rspi_htid,
    output logic                  rspi_ack_pending,
    input  logic                  rspi_snp_resp_take,
    input  logic                  rspi_snp_resp_no_data,
    input  logic                  rspi_ack_take,

    // DAT in check
    input  logic [HTID_WIDTH-1:0] dati_htid,
    output logic                  dati_allowed,
    input  logic                  dati_take
);

  localparam int NumHtids = 1 << HTID_WIDTH;
  localparam int AllowWidth = 2;

  logic [NumHtids-1:0]                 ack_pending_q;
  logic [NumHtids-1:0][AllowWidth-1:0] allow_q;
  logic [NumHtids-1:0]                 ack_pending_d;
  logic [NumHtids-1:0][AllowWidth-1:0] allow_d;

  // ---------------------------------------------------------------------------
  // Per-HTID state
  // ---------------------------------------------------------------------------

  // Snoop data and write data never share an HTID at one port, so both add to one count
  always_comb begin
    for (int htid = 0; htid < NumHtids; htid++) begin
      logic                snp_hit;
      logic                wrgo_hit;
      logic                resp_hit;
      logic                take_hit;
      logic                ack_set;
      logic                ack_clear;
      logic [AllowWidth:0] allow_sum;

      snp_hit = snp_valid && (snp_htid == HTID_WIDTH'(htid));
      wrgo_hit = wrgo_valid && (wrgo_htid == HTID_WIDTH'(htid));
      resp_hit = rspi_snp_resp_take && (rspi_htid == HTID_WIDTH'(htid));
      take_hit = dati_take && (dati_htid == HTID_WIDTH'(htid));
      ack_set   = (rsp_ack_valid && (rsp_ack_htid == HTID_WIDTH'(htid)))
                || (dat_ack_valid && (dat_ack_htid == HTID_WIDTH'(htid)));
      ack_clear = rspi_ack_take && (rspi_htid == HTID_WIDTH'(htid));

      ack_pending_d[htid] = ack_set || (ack_pending_q[htid] && !ack_clear);

      allow_sum = {1'b0, allow_q[htid]} - (AllowWidth + 1)'(take_hit);
      if (snp_hit && snp_data) begin
        allow_sum = allow_sum + (AllowWidth + 1)'(BEATS_PER_LINE);
      end
      if (wrgo_hit) begin
        allow_sum = allow_sum + (wrgo_one_beat ? (AllowWidth + 1)'(1)
                                               : (AllowWidth + 1)'(BEATS_PER_LINE));
      end

      if (resp_hit && rspi_snp_resp_no_data) begin
        allow_d[htid] = '0;
      end else if (allow_sum[AllowWidth]) begin
        allow_d[htid] = '1;
      end else begin
        allow_d[htid] = allow_sum[AllowWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_pending_q <= '0;
      allow_q       <= '0;
    end else begin
      ack_pending_q <= ack_pending_d;
      allow_q       <= allow_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------

  assign rspi_ack_pending = ack_pending_q[rspi_htid];
  assign dati_allowed     = allow_q[dati_htid] != '0;

endmodule
