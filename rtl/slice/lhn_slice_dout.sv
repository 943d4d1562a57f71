// -----------------------------------------------------------------------------
// lhn_slice_dout.sv
// Per-beat merge of the slice's data out sources
// -----------------------------------------------------------------------------

module lhn_slice_dout
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Forwarded beats passing through from the fabric
    input  logic     fwd_dout_valid,
    input  lhn_dat_t fwd_dout,
    output logic     dout_fwd_ready,

    // SLC data array reads
    input  logic     da_dout_valid,
    input  lhn_dat_t da_dout,
    output logic     dout_da_ready,

    // Entries whose direct reads have left the data array
    output logic                   dout_trk_da_done_valid,
    output logic [ENTRY_WIDTH-1:0] dout_trk_da_done_entry,

    // Memory reads
    input  logic     mem_dout_valid,
    input  lhn_dat_t mem_dout,
    output logic     dout_mem_ready,

    // Line buffer reads and atomic results
    input  logic     trk_dout_valid,
    input  lhn_dat_t trk_dout,
    output logic     dout_trk_ready,

    // Merged beats to the fabric
    output logic     dout_fab_valid,
    output lhn_dat_t dout_fab,
    input  logic     fab_dout_ready
);

  localparam int unsigned NumSources = 4;
  localparam int unsigned SrcFwd = 0;
  localparam int unsigned SrcDa = 1;
  localparam int unsigned SrcMem = 2;
  localparam int unsigned SrcTrk = 3;
  localparam int unsigned DatWidth = $bits(lhn_dat_t);

  // ---------------------------------------------------------------------------
  // Forward input register
  // ---------------------------------------------------------------------------

  // The fabric sees a registered ready on forwarded beats
  logic                fwd_skid_valid;
  logic [DatWidth-1:0] fwd_skid_data;
  logic                fwd_skid_ready;

  lhn_skid #(
      .WIDTH(DatWidth)
  ) u_fwd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fwd_dout_valid),
      .in_ready (dout_fwd_ready),
      .in_data  (fwd_dout),
      .out_valid(fwd_skid_valid),
      .out_ready(fwd_skid_ready),
      .out_data (fwd_skid_data)
  );

  // ---------------------------------------------------------------------------
  // Round-robin per beat
  // ---------------------------------------------------------------------------

  logic     [NumSources-1:0] source_valid;
  lhn_dat_t                  source_beat  [NumSources];
  logic     [NumSources-1:0] grant;
  logic                      grant_valid;
  logic     [           1:0] grant_index;
  logic                      out_ready;
  logic                      out_valid;
  logic     [  DatWidth-1:0] out_data;

  assign source_valid[SrcFwd] = fwd_skid_valid;
  assign source_valid[SrcDa]  = da_dout_valid;
  assign source_valid[SrcMem] = mem_dout_valid;
  assign source_valid[SrcTrk] = trk_dout_valid;

  assign source_beat[SrcFwd]  = lhn_dat_t'(fwd_skid_data);
  assign source_beat[SrcDa]   = da_dout;
  assign source_beat[SrcMem]  = mem_dout;
  assign source_beat[SrcTrk]  = trk_dout;

  lhn_rr_arb #(
      .N(NumSources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_valid),
      .accept     (out_ready),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  assign fwd_skid_ready = grant[SrcFwd] && out_ready;
  assign dout_da_ready  = grant[SrcDa] && out_ready;
  assign dout_mem_ready = grant[SrcMem] && out_ready;
  assign dout_trk_ready = grant[SrcTrk] && out_ready;

  // ---------------------------------------------------------------------------
  // Direct read completion
  // ---------------------------------------------------------------------------

  logic                   da_done_d;
  logic                   da_done_q;
  logic [ENTRY_WIDTH-1:0] da_done_entry_q;

  assign da_done_d = da_dout_valid && dout_da_ready && da_dout.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_done_q <= 1'b0;
    end else begin
      da_done_q <= da_done_d;
    end
  end

  always_ff @(posedge clk) begin
    if (da_done_d) begin
      da_done_entry_q <= da_dout.htid[ENTRY_WIDTH-1:0];
    end
  end

  assign dout_trk_da_done_valid = da_done_q;
  assign dout_trk_da_done_entry = da_done_entry_q;

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  lhn_skid #(
      .WIDTH(DatWidth)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid),
      .in_ready (out_ready),
      .in_data  (source_beat[grant_index]),
      .out_valid(out_valid),
      .out_ready(fab_dout_ready),
      .out_data (out_data)
  );

  assign dout_fab_valid = out_valid;
  assign dout_fab       = lhn_dat_t'(out_data);

endmodule
