// -----------------------------------------------------------------------------
// lhn_slice_dout_chk.sv
// Bound assertions for lhn_slice_dout
// -----------------------------------------------------------------------------

module lhn_slice_dout_chk
  import lhn_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     fwd_dout_valid,
    input lhn_dat_t fwd_dout,
    input logic     dout_fwd_ready,
    input logic     da_dout_valid,
    input lhn_dat_t da_dout,
    input logic     dout_da_ready,
    input logic     mem_dout_valid,
    input lhn_dat_t mem_dout,
    input logic     dout_mem_ready,
    input logic     trk_dout_valid,
    input lhn_dat_t trk_dout,
    input logic     dout_trk_ready,
    input logic     dout_fab_valid,
    input lhn_dat_t dout_fab,
    input logic     fab_dout_ready
);

  // ---------------------------------------------------------------------------
  // Beat order per line
  // ---------------------------------------------------------------------------

  // A line is named by its target port and txn_id. The HTID does not name it,
  // because a READ_ONCE entry is freed once its last beat has left the data
  // array, and can take a new line while that beat is still in this merge.
  localparam int unsigned LineKeyWidth = PORT_ID_WIDTH + TXN_ID_WIDTH;
  localparam int unsigned LineKeys = 1 << LineKeyWidth;

  logic [LineKeyWidth-1:0] fwd_key;
  logic [LineKeyWidth-1:0] da_key;
  logic [LineKeyWidth-1:0] mem_key;
  logic [LineKeyWidth-1:0] trk_key;
  logic [LineKeyWidth-1:0] out_key;

  assign fwd_key = {fwd_dout.tgt_port, fwd_dout.txn_id};
  assign da_key  = {da_dout.tgt_port, da_dout.txn_id};
  assign mem_key = {mem_dout.tgt_port, mem_dout.txn_id};
  assign trk_key = {trk_dout.tgt_port, trk_dout.txn_id};
  assign out_key = {dout_fab.tgt_port, dout_fab.txn_id};

  // Set while a line has sent beat 0 and not yet its beat 1
  logic [LineKeys-1:0] fwd_open_q;
  logic [LineKeys-1:0] da_open_q;
  logic [LineKeys-1:0] mem_open_q;
  logic [LineKeys-1:0] trk_open_q;
  logic [LineKeys-1:0] out_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_open_q <= '0;
      da_open_q  <= '0;
      mem_open_q <= '0;
      trk_open_q <= '0;
      out_open_q <= '0;
    end else begin
      if (fwd_dout_valid && dout_fwd_ready) begin
        fwd_open_q[fwd_key] <= !fwd_dout.beat;
      end
      if (da_dout_valid && dout_da_ready) begin
        da_open_q[da_key] <= !da_dout.beat;
      end
      if (mem_dout_valid && dout_mem_ready) begin
        mem_open_q[mem_key] <= !mem_dout.beat;
      end
      if (trk_dout_valid && dout_trk_ready) begin
        trk_open_q[trk_key] <= !trk_dout.beat;
      end
      if (dout_fab_valid && fab_dout_ready) begin
        out_open_q[out_key] <= !dout_fab.beat;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  property p_stable(logic valid, logic ready, lhn_dat_t beat);
    valid && !ready |=> valid && $stable(
        beat
    );
  endproperty

  property p_order(logic valid, logic ready, logic beat, logic [LineKeyWidth-1:0] key,
                   logic [LineKeys-1:0] open);
    valid && ready && beat |-> open[key];
  endproperty

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------

  a_fwd_stable :
  assert property (p_stable(fwd_dout_valid, dout_fwd_ready, fwd_dout))
  else $error("lhn_slice_dout forwarded beat changed while stalled");

  a_da_stable :
  assert property (p_stable(da_dout_valid, dout_da_ready, da_dout))
  else $error("lhn_slice_dout data array beat changed while stalled");

  a_mem_stable :
  assert property (p_stable(mem_dout_valid, dout_mem_ready, mem_dout))
  else $error("lhn_slice_dout memory beat changed while stalled");

  a_trk_stable :
  assert property (p_stable(trk_dout_valid, dout_trk_ready, trk_dout))
  else $error("lhn_slice_dout tracker beat changed while stalled");

  a_fwd_order :
  assert property (p_order(fwd_dout_valid, dout_fwd_ready, fwd_dout.beat, fwd_key, fwd_open_q))
  else $error("lhn_slice_dout forwarded beat 1 without beat 0");

  a_da_order :
  assert property (p_order(da_dout_valid, dout_da_ready, da_dout.beat, da_key, da_open_q))
  else $error("lhn_slice_dout data array beat 1 without beat 0");

  a_mem_order :
  assert property (p_order(mem_dout_valid, dout_mem_ready, mem_dout.beat, mem_key, mem_open_q))
  else $error("lhn_slice_dout memory beat 1 without beat 0");

  a_trk_order :
  assert property (p_order(trk_dout_valid, dout_trk_ready, trk_dout.beat, trk_key, trk_open_q))
  else $error("lhn_slice_dout tracker beat 1 without beat 0");

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  a_out_stable :
  assert property (p_stable(dout_fab_valid, fab_dout_ready, dout_fab))
  else $error("lhn_slice_dout output changed while stalled");

  a_out_order :
  assert property (p_order(dout_fab_valid, fab_dout_ready, dout_fab.beat, out_key, out_open_q))
  else $error("lhn_slice_dout output beat 1 before its beat 0");

  a_one_grant :
  assert property ($onehot0({dout_da_ready, dout_mem_ready, dout_trk_ready}))
  else $error("lhn_slice_dout took two beats in one cycle");

endmodule

bind lhn_slice_dout lhn_slice_dout_chk u_lhn_slice_dout_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fwd_dout_valid(fwd_dout_valid),
    .fwd_dout      (fwd_dout),
    .dout_fwd_ready(dout_fwd_ready),
    .da_dout_valid (da_dout_valid),
    .da_dout       (da_dout),
    .dout_da_ready (dout_da_ready),
    .mem_dout_valid(mem_dout_valid),
    .mem_dout      (mem_dout),
    .dout_mem_ready(dout_mem_ready),
    .trk_dout_valid(trk_dout_valid),
    .trk_dout      (trk_dout),
    .dout_trk_ready(dout_trk_ready),
    .dout_fab_valid(dout_fab_valid),
    .dout_fab      (dout_fab),
    .fab_dout_ready(fab_dout_ready)
);
