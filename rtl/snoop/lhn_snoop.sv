// -----------------------------------------------------------------------------
// lhn_snoop.sv
// Snoop queue, multicast issue and response aggregation
// -----------------------------------------------------------------------------

module lhn_snoop
  import lhn_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,

    // Snoop requests from the pipeline, one per tracker entry
    input logic         pipe_snp_req_valid,
    input lhn_snp_req_t pipe_snp_req,

    // Snoop messages to the fabric
    output logic         snp_fab_snp_valid,
    output lhn_snp_msg_t snp_fab_snp,
    input  logic         fab_snp_snp_ready,

    // Snoop responses and snoop data beats taken by the tracker
    input logic          fab_snp_rsp_valid,
    input lhn_rspi_msg_t fab_snp_rsp,
    input logic          fab_snp_dat_valid,
    input lhn_dati_msg_t fab_snp_dat,

    // Poisoned beats that stand in for an O owner's missing data
    output logic          snp_trk_dat_valid,
    output lhn_dati_msg_t snp_trk_dat,
    input  logic          trk_snp_dat_ready,

    // Aggregated outcome to the tracker
    output logic                                snp_trk_done_valid,
    output logic            [  ENTRY_WIDTH-1:0] snp_trk_done_entry,
    output lhn_snp_result_t                     snp_trk_done_result,
    output logic            [PORT_ID_WIDTH-1:0] snp_trk_done_port,

    // Stray responses and answers that break the snoop table
    output lhn_ras_event_t snp_cfg_event
);

  localparam int unsigned BeatCountWidth = 6;
  localparam int unsigned MsgDepth = 3;
  localparam int unsigned MsgCountWidth = $clog2(MsgDepth + 1);
  localparam int unsigned PortIndexWidth = $clog2(NUM_REQ_PORTS);
  localparam int unsigned RequestWidth = LINE_ADDR_WIDTH + $bits(lhn_opcode_e);

  typedef struct packed {
    lhn_snp_opcode_e            opcode;
    logic [NUM_REQ_PORTS-1:0]   targets;
    logic [NUM_REQ_PORTS-1:0]   inv_targets;
    logic [LINE_ADDR_WIDTH-1:0] line_addr;
    logic [PORT_ID_WIDTH-1:0]   fwd_port;
    logic [TXN_ID_WIDTH-1:0]    fwd_txn_id;
  } snoop_slot_t;

  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
    snoop_slot_t            slot;
  } snoop_msg_t;

  localparam int unsigned SlotWidth = $bits(snoop_slot_t);
  localparam int unsigned MsgWidth = $bits(snoop_msg_t);

  // ---------------------------------------------------------------------------
  // Snoop queue
  // ---------------------------------------------------------------------------

  logic                            order_push;
  logic                            order_ready;
  logic                            order_valid;
  logic                            order_pop;
  logic        [  ENTRY_WIDTH-1:0] order_entry;
  snoop_slot_t                     slot_write;
  logic        [    SlotWidth-1:0] slot_read_data;
  logic                            read_valid_q;
  logic        [  ENTRY_WIDTH-1:0] read_entry_q;
  snoop_msg_t                      msg_in;
  logic                            msg_valid;
  logic                            msg_pop;
  logic        [     MsgWidth-1:0] msg_out_data;
  snoop_msg_t                      msg_head;
  logic        [MsgCountWidth-1:0] msg_count;
  logic                            msg_in_ready;
  logic                            order_full;
  logic                            order_empty;
  logic                            msg_full;
  logic                            msg_empty;
  logic        [    ENTRY_WIDTH:0] order_count;

  assign order_push = pipe_snp_req_valid;

  lhn_fifo #(
      .WIDTH  (ENTRY_WIDTH),
      .DEPTH  (ENTRIES),
      .OUT_REG(1'b1)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_ready),
      .in_data  (pipe_snp_req.entry),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_entry),
      .count    (order_count),
      .full     (order_full),
      .empty    (order_empty)
  );

  assign slot_write.opcode      = pipe_snp_req.opcode;
  assign slot_write.targets     = pipe_snp_req.targets;
  assign slot_write.inv_targets = pipe_snp_req.inv_targets;
  assign slot_write.line_addr   = pipe_snp_req.line_addr;
  assign slot_write.fwd_port    = pipe_snp_req.fwd_port;
  assign slot_write.fwd_txn_id  = pipe_snp_req.fwd_txn_id;

  // The slot is read at least one cycle after its write, because the order FIFO has no bypass
  lhn_ram_1r1w #(
      .WIDTH(SlotWidth),
      .DEPTH(ENTRIES)
  ) u_slot_ram (
      .clk          (clk),
      .write_enable (pipe_snp_req_valid),
      .write_mask   (1'b1),
      .write_address(pipe_snp_req.entry),
      .write_data   (slot_write),
      .read_enable  (order_pop),
      .read_address (order_entry),
      .read_data    (slot_read_data)
  );

  // A slot leaves the order FIFO only when the message FIFO has room for it
  assign order_pop = order_valid && ((32'(msg_count) + 32'(read_valid_q)) < MsgDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= order_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (order_pop) begin
      read_entry_q <= order_entry;
    end
  end

  assign msg_in.entry = read_entry_q;
  assign msg_in.slot  = snoop_slot_t'(slot_read_data);

  lhn_fifo #(
      .WIDTH(MsgWidth),
      .DEPTH(MsgDepth)
  ) u_msg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_q),
      .in_ready (msg_in_ready),
      .in_data  (msg_in),
      .out_valid(msg_valid),
      .out_ready(msg_pop),
      .out_data (msg_out_data),
      .count    (msg_count),
      .full     (msg_full),
      .empty    (msg_empty)
  );

  assign msg_head = snoop_msg_t'(msg_out_data);

  // Both FIFOs are sized so that a push always finds room, which the checker asserts
  logic unused_fifo_status;
  assign unused_fifo_status = ^{order_ready, order_count, order_full, order_empty, msg_in_ready,
                                msg_full, msg_empty};

  // ---------------------------------------------------------------------------
  // Multicast issue
  // ---------------------------------------------------------------------------

  logic primary_sent_q;
  logic send_primary;
  logic send_inv;
  logic last_message;
  logic message_taken;
  logic primary_sent_en;

  // The opcode goes to the targets first, then SNP_INV to the other holders
  assign send_primary = msg_valid && (msg_head.slot.targets != '0) && !primary_sent_q;
  assign send_inv = msg_valid && (msg_head.slot.inv_targets != '0);
  assign last_message = !(send_primary && send_inv);
  assign message_taken = snp_fab_snp_valid && fab_snp_snp_ready;

  assign snp_fab_snp_valid = send_primary || send_inv;
  assign snp_fab_snp.snp.opcode = send_primary ? msg_head.slot.opcode : SNP_INV;
  assign snp_fab_snp.snp.line_addr = msg_head.slot.line_addr;
  assign snp_fab_snp.snp.htid = htid_of(strap_slice_id, msg_head.entry);
  assign snp_fab_snp.snp.fwd_port = msg_head.slot.fwd_port;
  assign snp_fab_snp.snp.fwd_txn_id = msg_head.slot.fwd_txn_id;
  assign snp_fab_snp.targets = send_primary ? msg_head.slot.targets : msg_head.slot.inv_targets;

  // An empty request retires without a message
  assign msg_pop = msg_valid && (!snp_fab_snp_valid || (message_taken && last_message));
  assign primary_sent_en = msg_pop || (message_taken && !last_message);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primary_sent_q <= 1'b0;
    end else if (primary_sent_en) begin
      primary_sent_q <= !msg_pop;
    end
  end

  // ---------------------------------------------------------------------------
  // Response and data decode
  // ---------------------------------------------------------------------------

  logic                             rsp_valid;
  logic        [   ENTRY_WIDTH-1:0] rsp_entry;
  logic        [PortIndexWidth-1:0] rsp_port;
  logic                             rsp_port_legal;
  logic                             rsp_slice_match;
  lhn_cstate_e                      rsp_state;
  logic                             rsp_data;
  logic                             rsp_fwd;
  logic        [   ENTRIES-1:0] rsp_hit;
  logic                             rsp_stray;
  logic                             dat_valid;
  logic        [   ENTRY_WIDTH-1:0] dat_entry;

  assign rsp_entry = fab_snp_rsp.rsp.htid[ENTRY_WIDTH-1:0];
  assign rsp_port = fab_snp_rsp.src_port[PortIndexWidth-1:0];
  assign rsp_port_legal = fab_snp_rsp.src_port < PORT_ID_WIDTH'(NUM_REQ_PORTS);
  assign rsp_slice_match = fab_snp_rsp.rsp.htid[HTID_WIDTH-1:ENTRY_WIDTH] == strap_slice_id;
  assign rsp_state = fab_snp_rsp.rsp.new_state;
  assign rsp_data = fab_snp_rsp.rsp.data_to_home;
  assign rsp_fwd = fab_snp_rsp.rsp.forwarded;
  assign rsp_valid       = fab_snp_rsp_valid && (fab_snp_rsp.rsp.opcode == RSPI_SNP_RESP) &&
                           rsp_port_legal && rsp_slice_match;

  // Only the opcode and HTID of a data beat matter here
  logic unused_dat_fields;
  assign unused_dat_fields = ^fab_snp_dat;

  assign dat_entry = fab_snp_dat.dat.htid[ENTRY_WIDTH-1:0];
  assign dat_valid = fab_snp_dat_valid && (fab_snp_dat.dat.opcode == DAT_SNOOP) &&
                     (fab_snp_dat.dat.htid[HTID_WIDTH-1:ENTRY_WIDTH] == strap_slice_id);

  // ---------------------------------------------------------------------------
  // Answer checks
  // ---------------------------------------------------------------------------

  // New states allowed after each snoop. State I is always allowed.
  function automatic logic state_allowed(input lhn_snp_opcode_e opcode, input lhn_cstate_e state);
    logic allowed;
    case (opcode)
      SNP_FWD_SHARED: allowed = (state == CS_I) || (state == CS_S) || (state == CS_O);
      SNP_ONCE: allowed = (state == CS_I) || (state == CS_E) || (state == CS_M) || (state == CS_O);
      SNP_CLEAN: allowed = (state == CS_I) || (state == CS_S) || (state == CS_E);
      default: allowed = state == CS_I;
    endcase
    return allowed;
  endfunction

  // A disallowed state is taken as I after a snoop that invalidates, and as O
  // otherwise, which keeps the holder answerable for the line
  function automatic lhn_cstate_e state_taken(input lhn_snp_opcode_e opcode,
                                              input lhn_cstate_e state);
    lhn_cstate_e taken;
    taken = state;
    if (!state_allowed(opcode, state)) begin
      case (opcode)
        SNP_FWD_SHARED, SNP_ONCE, SNP_CLEAN: taken = CS_O;
        default:                             taken = CS_I;
      endcase
    end
    return taken;
  endfunction

  // ---------------------------------------------------------------------------
  // Aggregation per entry
  // ---------------------------------------------------------------------------

  logic                                 active_q          [ENTRIES];
  logic                                 issued_q          [ENTRIES];
  lhn_snp_opcode_e                      opcode_q          [ENTRIES];
  logic            [ NUM_REQ_PORTS-1:0] primary_q         [ENTRIES];
  logic            [ NUM_REQ_PORTS-1:0] pending_q         [ENTRIES];
  logic            [ NUM_REQ_PORTS-1:0] holders_q         [ENTRIES];
  logic                                 any_data_q        [ENTRIES];
  logic                                 forwarded_q       [ENTRIES];
  logic                                 dirty_q           [ENTRIES];
  logic                                 protocol_err_q    [ENTRIES];
  lhn_cstate_e                          owner_state_q     [ENTRIES];
  logic                                 owner_dirty_q     [ENTRIES];
  logic            [       ENTRIES-1:0] state_bad;
  logic            [       ENTRIES-1:0] owner_missing;
  logic            [       ENTRIES-1:0] standin_pending_q;
  logic            [       ENTRIES-1:0] standin_take;
  logic            [BeatCountWidth-1:0] beats_due_q       [ENTRIES];
  logic            [BeatCountWidth-1:0] beats_seen_q      [ENTRIES];
  logic            [       ENTRIES-1:0] complete;
  logic            [       ENTRIES-1:0] done_grant;
  logic                                 done_grant_valid;
  logic            [   ENTRY_WIDTH-1:0] done_grant_index;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic accept;
    logic issue_done;
    logic respond;
    logic beat_seen;
    logic retire;
    logic to_primary;
    logic is_forward;
    logic data_dirty;
    logic state_en;
    lhn_snp_opcode_e answered;
    lhn_cstate_e state;
    logic data_home;

    assign accept = pipe_snp_req_valid && (pipe_snp_req.entry == ENTRY_WIDTH'(entry));
    assign issue_done = msg_pop && (msg_head.entry == ENTRY_WIDTH'(entry));
    assign respond = rsp_hit[entry];
    assign beat_seen = dat_valid && (dat_entry == ENTRY_WIDTH'(entry)) && active_q[entry];
    assign retire = done_grant[entry];
    assign state_en = accept || respond;

    assign rsp_hit[entry] = rsp_valid && (rsp_entry == ENTRY_WIDTH'(entry)) && active_q[entry] &&
                            pending_q[entry][rsp_port];

    // Only the opcode's own targets report the owner's state and decide a forward's outcome
    assign to_primary = primary_q[entry][rsp_port];
    assign is_forward = (opcode_q[entry] == SNP_FWD_SHARED) || (opcode_q[entry] == SNP_FWD_UNIQUE);

    // The other holders of a multicast were sent INV
    assign answered = to_primary ? opcode_q[entry] : SNP_INV;
    assign state = state_taken(answered, rsp_state);
    assign state_bad[entry] = respond && !state_allowed(answered, rsp_state);

    // The owner of an O line must send its dirty data home, and poisoned beats
    // stand in when it does not
    assign owner_missing[entry] = respond && to_primary && owner_dirty_q[entry] && !rsp_data &&
                                  ((opcode_q[entry] == SNP_INV_DATA) ||
                                   (opcode_q[entry] == SNP_CLEAN));
    assign data_home = rsp_data || owner_missing[entry];

    always_comb begin
      case (opcode_q[entry])
        SNP_INV_DATA, SNP_CLEAN: data_dirty = data_home;
        SNP_ONCE: data_dirty = rsp_data && ((state == CS_M) || (state == CS_O));
        SNP_FWD_SHARED: data_dirty = state == CS_O;
        default: data_dirty = 1'b0;
      endcase
    end

    // Flags and vectors
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[entry]       <= 1'b0;
        issued_q[entry]       <= 1'b0;
        opcode_q[entry]       <= SNP_INV;
        primary_q[entry]      <= '0;
        pending_q[entry]      <= '0;
        holders_q[entry]      <= '0;
        any_data_q[entry]     <= 1'b0;
        forwarded_q[entry]    <= 1'b0;
        dirty_q[entry]        <= 1'b0;
        protocol_err_q[entry] <= 1'b0;
        owner_state_q[entry]  <= CS_I;
        owner_dirty_q[entry]  <= 1'b0;
      end else begin
        if (accept || retire) begin
          active_q[entry] <= accept;
        end
        if (accept || issue_done) begin
          issued_q[entry] <= issue_done;
        end
        if (accept) begin
          opcode_q[entry]      <= pipe_snp_req.opcode;
          primary_q[entry]     <= pipe_snp_req.targets;
          owner_dirty_q[entry] <= pipe_snp_req.owner_dirty;
        end
        if (state_en) begin
          if (accept) begin
            pending_q[entry]      <= pipe_snp_req.targets | pipe_snp_req.inv_targets;
            holders_q[entry]      <= '0;
            any_data_q[entry]     <= 1'b0;
            forwarded_q[entry]    <= 1'b0;
            dirty_q[entry]        <= 1'b0;
            protocol_err_q[entry] <= 1'b0;
            owner_state_q[entry]  <= CS_I;
          end else begin
            pending_q[entry][rsp_port] <= 1'b0;
            holders_q[entry][rsp_port] <= state != CS_I;
            if (data_home) begin
              any_data_q[entry] <= 1'b1;
            end
            if (rsp_fwd) begin
              forwarded_q[entry] <= 1'b1;
            end
            if (to_primary && data_dirty) begin
              dirty_q[entry] <= 1'b1;
            end
            if (to_primary && is_forward && !rsp_data && !rsp_fwd) begin
              protocol_err_q[entry] <= 1'b1;
            end
            if (to_primary && (state != CS_I)) begin
              owner_state_q[entry] <= state;
            end
          end
        end
      end
    end

    // Beat counts
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_due_q[entry]  <= '0;
        beats_seen_q[entry] <= '0;
      end else begin
        if (accept) begin
          beats_due_q[entry] <= '0;
        end else if (respond && data_home) begin
          beats_due_q[entry] <= beats_due_q[entry] + BeatCountWidth'(BEATS_PER_LINE);
        end
        if (accept) begin
          beats_seen_q[entry] <= '0;
        end else if (beat_seen && (beats_seen_q[entry] != '1)) begin
          beats_seen_q[entry] <= beats_seen_q[entry] + 1'b1;
        end
      end
    end

    // Extra beats beyond the responses' count do not hold the entry up
    assign complete[entry] = active_q[entry] && issued_q[entry] && (pending_q[entry] == '0) &&
                             (beats_seen_q[entry] >= beats_due_q[entry]);
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  lhn_rr_arb #(
      .N(ENTRIES)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (complete),
      .accept     (1'b1),
      .grant      (done_grant),
      .grant_valid(done_grant_valid),
      .grant_index(done_grant_index)
  );

  logic                                done_valid_q;
  logic            [  ENTRY_WIDTH-1:0] done_entry_q;
  lhn_snp_result_t                     done_result_q;
  lhn_snp_result_t                     done_result_d;
  logic            [PORT_ID_WIDTH-1:0] done_port_d;
  logic            [PORT_ID_WIDTH-1:0] done_port_q;

  assign done_result_d.any_data     = any_data_q[done_grant_index];
  assign done_result_d.forwarded    = forwarded_q[done_grant_index];
  assign done_result_d.dirty        = dirty_q[done_grant_index];
  assign done_result_d.protocol_err = protocol_err_q[done_grant_index];
  assign done_result_d.owner_state  = owner_state_q[done_grant_index];
  assign done_result_d.holders_left = holders_q[done_grant_index];

  // Port of the forward or ONCE target, the one primary target of those snoops
  always_comb begin
    done_port_d = '0;
    for (int port = NUM_REQ_PORTS - 1; port >= 0; port--) begin
      if (primary_q[done_grant_index][port]) begin
        done_port_d = PORT_ID_WIDTH'(port);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (done_grant_valid) begin
      done_entry_q  <= done_grant_index;
      done_result_q <= done_result_d;
      done_port_q   <= done_port_d;
    end
  end

  assign snp_trk_done_valid  = done_valid_q;
  assign snp_trk_done_entry  = done_entry_q;
  assign snp_trk_done_result = done_result_q;
  assign snp_trk_done_port   = done_port_q;

  // ---------------------------------------------------------------------------
  // Stand-in beats
  // ---------------------------------------------------------------------------

  logic                   standin_busy_q;
  logic [ENTRY_WIDTH-1:0] standin_entry_q;
  logic                   standin_beat_q;
  logic                   standin_start;
  logic [ENTRY_WIDTH-1:0] standin_next;
  logic                   standin_sent;

  // Lowest pending entry first. The beats are rare, so no fairness is needed.
  always_comb begin
    standin_next = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (standin_pending_q[entry]) begin
        standin_next = ENTRY_WIDTH'(entry);
      end
    end
  end

  assign standin_start = !standin_busy_q && (standin_pending_q != '0);
  assign standin_sent  = snp_trk_dat_valid && trk_snp_dat_ready;
  assign standin_take  = standin_start ? (ENTRIES'(1) << standin_next) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      standin_pending_q <= '0;
      standin_busy_q    <= 1'b0;
      standin_beat_q    <= 1'b0;
    end else begin
      standin_pending_q <= (standin_pending_q | owner_missing) & ~standin_take;
      if (standin_start) begin
        standin_busy_q <= 1'b1;
        standin_beat_q <= 1'b0;
      end else if (standin_sent) begin
        standin_busy_q <= !standin_beat_q;
        standin_beat_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (standin_start) begin
      standin_entry_q <= standin_next;
    end
  end

  // The tracker's buffer does not read the source port of a beat
  always_comb begin
    snp_trk_dat            = '0;
    snp_trk_dat.dat.opcode = DAT_SNOOP;
    snp_trk_dat.dat.htid   = htid_of(strap_slice_id, standin_entry_q);
    snp_trk_dat.dat.state  = CS_I;
    snp_trk_dat.dat.beat   = standin_beat_q;
    snp_trk_dat.dat.poison = 1'b1;
    snp_trk_dat.dat.be     = '1;
  end

  assign snp_trk_dat_valid = standin_busy_q;

  // ---------------------------------------------------------------------------
  // Protocol events
  // ---------------------------------------------------------------------------

  // The line and opcode of each snooping transaction are kept for its error
  // records, which therefore leave two cycles after the answer. Stray answers
  // take the same two cycles, so one record leaves per cycle.
  logic                                 answer_bad;
  logic                                 check_valid_q;
  logic                                 check_stray_q;
  logic                                 check_state_q;
  logic                                 check_owner_q;
  logic           [  PORT_ID_WIDTH-1:0] check_port_q;
  logic           [   RequestWidth-1:0] request_data;
  logic           [LINE_ADDR_WIDTH-1:0] request_line;
  lhn_opcode_e                          request_opcode;
  logic                                 event_valid_q;
  lhn_ras_event_t                       event_d;
  lhn_ras_event_t                       event_q;

  assign rsp_stray  = fab_snp_rsp_valid && (fab_snp_rsp.rsp.opcode == RSPI_SNP_RESP) && !(|rsp_hit);
  assign answer_bad = (state_bad != '0) || (owner_missing != '0);

  lhn_ram_1r1w #(
      .WIDTH(RequestWidth),
      .DEPTH(NUM_ENTRIES)
  ) u_request_ram (
      .clk          (clk),
      .write_enable (pipe_snp_req_valid),
      .write_mask   (1'b1),
      .write_address(pipe_snp_req.entry),
      .write_data   ({pipe_snp_req.line_addr, pipe_snp_req.req_opcode}),
      .read_enable  (answer_bad),
      .read_address (rsp_entry),
      .read_data    (request_data)
  );

  assign request_line   = request_data[RequestWidth-1:$bits(lhn_opcode_e)];
  assign request_opcode = lhn_opcode_e'(request_data[$bits(lhn_opcode_e)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      check_valid_q <= rsp_stray || answer_bad;
      event_valid_q <= check_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_stray || answer_bad) begin
      check_stray_q <= rsp_stray;
      check_state_q <= state_bad != '0;
      check_owner_q <= owner_missing != '0;
      check_port_q  <= fab_snp_rsp.src_port;
    end
  end

  // An answer with both errors is one record of two events, named by the state
  always_comb begin
    event_d           = '0;
    event_d.valid     = 1'b1;
    event_d.err_class = ERR_PROTOCOL;
    event_d.slice     = strap_slice_id;
    event_d.port      = check_port_q;
    if (check_stray_q) begin
      event_d.syndrome = CAUSE_SNP_RESP_UNEXP;
    end else begin
      event_d.syndrome = check_state_q ? CAUSE_BAD_SNP_STATE : CAUSE_OWNER_NO_DATA;
      event_d.addr     = {request_line, LINE_OFFSET_WIDTH'(0)};
      event_d.opcode   = request_opcode;
      event_d.extra    = RAS_EXTRA_WIDTH'(check_state_q && check_owner_q);
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_q) begin
      event_q <= event_d;
    end
  end

  always_comb begin
    snp_cfg_event       = event_q;
    snp_cfg_event.valid = event_valid_q;
  end

endmodule
