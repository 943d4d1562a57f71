// -----------------------------------------------------------------------------
// lhn_slice_standin.sv
// Behavioural home slice with a line memory, for unit tests
// -----------------------------------------------------------------------------

// The stand-in takes the slice's module name and ports, so that the top
// elaborates around it, and reads only the fields it needs
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

module lhn_slice
  import lhn_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,

    input  logic          fab_slc_req_valid,
    input  lhn_req_msg_t  fab_slc_req,
    output logic          slc_fab_req_ready,
    input  logic          fab_slc_rsp_valid,
    input  lhn_rspi_msg_t fab_slc_rsp,
    output logic          slc_fab_rsp_ready,
    input  logic          fab_slc_dat_valid,
    input  lhn_dati_msg_t fab_slc_dat,
    output logic          slc_fab_dat_ready,
    output logic          slc_fab_snp_valid,
    output lhn_snp_msg_t  slc_fab_snp,
    input  logic          fab_slc_snp_ready,
    output logic          slc_fab_rsp_valid,
    output lhn_rspo_msg_t slc_fab_rsp,
    input  logic          fab_slc_rsp_ready,
    output logic          slc_fab_dat_valid,
    output lhn_dat_t      slc_fab_dat,
    input  logic          fab_slc_dat_ready,

    output logic        slc_mem_aw_valid,
    output lhn_axi_ax_t slc_mem_aw,
    input  logic        mem_slc_aw_ready,
    output logic        slc_mem_w_valid,
    output lhn_axi_w_t  slc_mem_w,
    input  logic        mem_slc_w_ready,
    input  logic        mem_slc_b_valid,
    input  lhn_axi_b_t  mem_slc_b,
    output logic        slc_mem_b_ready,
    output logic        slc_mem_ar_valid,
    output lhn_axi_ax_t slc_mem_ar,
    input  logic        mem_slc_ar_ready,
    input  logic        mem_slc_r_valid,
    input  lhn_axi_r_t  mem_slc_r,
    output logic        slc_mem_r_ready,

    input  lhn_slice_cfg_t                            cfg_slc_cfg,
    input  logic                                      cfg_slc_init_done,
    output lhn_slice_status_t                         slc_cfg_status,
    output lhn_ras_event_t    [SLICE_EVT_SOURCES-1:0] slc_cfg_event
);

  localparam int Entries = NUM_ENTRIES;

  typedef struct {
    int unsigned   due;
    lhn_rspo_msg_t rsp;
    logic          is_data;
    lhn_dat_t      dat;
  } action_t;

  typedef enum int {
    ENTRY_FREE,
    ENTRY_WRITE,
    ENTRY_ACK
  } entry_kind_e;

  typedef struct {
    entry_kind_e                kind;
    logic [LINE_ADDR_WIDTH-1:0] line;
    lhn_req_msg_t               msg;
    int                         beats;
  } entry_t;

  int                                            init_cycles;
  int                                            retry_percent;
  int                                            latency_max;
  int                                            beat_gap_max;
  int unsigned                                   cycle;
  logic          [BEATS_PER_LINE*DATA_WIDTH-1:0] memory        [logic     [LINE_ADDR_WIDTH-1:0]];
  entry_t                                        entry         [Entries];
  action_t                                       actions       [      $];
  int                                            grants        [      $];
  lhn_rspo_msg_t                                 rsp_queue     [      $];
  lhn_dat_t                                      dat_queue     [      $];
  logic                                          rsp_hold;
  logic                                          dat_hold;

  // Lines whose address has this value in bits 47:44 answer with errors
  localparam logic [3:0] ErrorTag = 4'hE;

  // Content of a line never written, shared with the testbenches
  function automatic logic [BEATS_PER_LINE*DATA_WIDTH-1:0] initial_line(
      input logic [LINE_ADDR_WIDTH-1:0] line);
    logic [BEATS_PER_LINE*DATA_WIDTH-1:0] value;
    for (int word = 0; word < BEATS_PER_LINE * DATA_WIDTH / 32; word++) begin
      value[word*32+:32] = line[31:0] * 32'h9E37_79B1 + 32'(word) * 32'h0101_0101;
    end
    return value;
  endfunction

  function automatic logic [BEATS_PER_LINE*DATA_WIDTH-1:0] read_line(
      input logic [LINE_ADDR_WIDTH-1:0] line);
    return memory.exists(line) ? memory[line] : initial_line(line);
  endfunction

  function automatic logic error_line(input logic [LINE_ADDR_WIDTH-1:0] line);
    return line[LINE_ADDR_WIDTH-1-:4] == ErrorTag;
  endfunction

  function automatic int urand(input int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic lhn_rspo_msg_t make_rsp(input lhn_req_msg_t msg,
                                             input lhn_rspo_opcode_e opcode, input int index);
    lhn_rspo_msg_t rsp;
    rsp = '0;
    rsp.rsp.opcode = opcode;
    rsp.rsp.txn_id = msg.req.txn_id;
    rsp.rsp.htid = htid_of(strap_slice_id, ENTRY_WIDTH'(index));
    rsp.rsp.state = CS_I;
    rsp.rsp.slice = strap_slice_id;
    rsp.rsp.retry_class = ((msg.req.opcode == OP_WB_DIRTY) || (msg.req.opcode == OP_WB_CLEAN)
                           || (msg.req.opcode == OP_EVICT)) ? CLASS_EVICT : CLASS_GENERAL;
    rsp.tgt_port = msg.src_port;
    return rsp;
  endfunction

  task automatic schedule_rsp(input lhn_rspo_msg_t rsp);
    actions.push_back('{due: cycle + 2 + urand(latency_max), rsp: rsp, is_data: 1'b0, dat: '0});
  endtask

  task automatic schedule_dat(input lhn_dat_t dat, input int unsigned due);
    actions.push_back('{due: due, rsp: '0, is_data: 1'b1, dat: dat});
  endtask

  function automatic int free_entry();
    for (int index = 0; index < Entries; index++) begin
      if (entry[index].kind == ENTRY_FREE) begin
        return index;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  task automatic take_request(input lhn_req_msg_t msg);
    int                                          index;
    logic        [          LINE_ADDR_WIDTH-1:0] line;
    logic        [BEATS_PER_LINE*DATA_WIDTH-1:0] value;
    int unsigned                                 due;
    line  = msg.req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    index = free_entry();
    if (!msg.req.resend && (urand(100) < retry_percent)) begin
      lhn_rspo_msg_t retry;
      // The retry leaves at once, so its credit grant, queued later, always follows it
      retry = make_rsp(msg, RSPO_RETRY, 0);
      actions.push_back('{due: cycle + 1, rsp: retry, is_data: 1'b0, dat: '0});
      grants.push_back(int'(msg.src_port) * 2 + int'(retry.rsp.retry_class));
      return;
    end
    case (msg.req.opcode)
      OP_READ_ONCE, OP_RD_SHARED, OP_RD_UNIQUE: begin
        value = read_line(line);
        due   = cycle + 2 + urand(latency_max);
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          lhn_dat_t dat;
          dat          = '0;
          dat.opcode   = DAT_READ;
          dat.htid     = htid_of(strap_slice_id, ENTRY_WIDTH'(index));
          dat.tgt_port = msg.src_port;
          dat.txn_id   = msg.req.txn_id;
          dat.state    = (msg.req.opcode == OP_READ_ONCE) ? CS_I : CS_E;
          dat.beat     = 1'(beat);
          dat.be       = '1;
          dat.data     = value[beat*DATA_WIDTH+:DATA_WIDTH];
          dat.poison   = error_line(line);
          dat.resp_err = error_line(line);
          schedule_dat(dat, due);
          due += 1 + ((beat_gap_max > 0) ? urand(beat_gap_max + 1) : 0);
        end
        if (msg.req.opcode != OP_READ_ONCE) begin
          entry[index].kind = ENTRY_ACK;
        end
      end
      OP_WR_UNIQUE_FULL, OP_WR_UNIQUE_PTL, OP_WB_DIRTY, OP_WB_CLEAN, OP_ATOMIC: begin
        if (error_line(
                line
            ) && (msg.req.opcode != OP_WB_DIRTY) && (msg.req.opcode != OP_WB_CLEAN) && (urand(
                2
            ) == 0)) begin
          schedule_rsp(make_rsp(msg, RSPO_ERROR, index));
          return;
        end
        entry[index].kind  = ENTRY_WRITE;
        entry[index].line  = line;
        entry[index].msg   = msg;
        entry[index].beats = (msg.req.opcode == OP_ATOMIC) ? 1 : BEATS_PER_LINE;
        schedule_rsp(make_rsp(msg, RSPO_WR_GO, index));
      end
      OP_UPGRADE: begin
        entry[index].kind = ENTRY_ACK;
        schedule_rsp(make_rsp(msg, RSPO_COMP, index));
      end
      default: begin
        schedule_rsp(make_rsp(msg, RSPO_COMP, index));
      end
    endcase
  endtask

  task automatic take_data(input lhn_dat_t dat);
    int                                   index;
    logic [BEATS_PER_LINE*DATA_WIDTH-1:0] value;
    index = int'(dat.htid[ENTRY_WIDTH-1:0]);
    if (entry[index].kind != ENTRY_WRITE) begin
      $error("slice stand-in %0d: data for entry %0d, which expects none", strap_slice_id, index);
      return;
    end
    value = read_line(entry[index].line);
    for (int byte_index = 0; byte_index < BE_WIDTH; byte_index++) begin
      if (dat.be[byte_index]) begin
        value[dat.beat*DATA_WIDTH+byte_index*8+:8] = dat.data[byte_index*8+:8];
      end
    end
    memory[entry[index].line] = value;
    entry[index].beats--;
    if (entry[index].beats == 0) begin
      lhn_req_msg_t msg;
      msg = entry[index].msg;
      entry[index].kind = ENTRY_FREE;
      if ((msg.req.opcode == OP_WR_UNIQUE_FULL) || (msg.req.opcode == OP_WR_UNIQUE_PTL)) begin
        schedule_rsp(make_rsp(msg, error_line(entry[index].line) ? RSPO_ERROR : RSPO_COMP, index));
      end else if (msg.req.opcode == OP_ATOMIC) begin
        lhn_dat_t old_value;
        old_value          = dat;
        old_value.opcode   = DAT_READ;
        old_value.tgt_port = msg.src_port;
        old_value.txn_id   = msg.req.txn_id;
        old_value.beat     = 1'b0;
        schedule_dat(old_value, cycle + 2 + urand(latency_max));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle behaviour
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("standin_init=%d", init_cycles)) begin
      init_cycles = 40;
    end
    if (!$value$plusargs("standin_retry=%d", retry_percent)) begin
      retry_percent = 0;
    end
    if (!$value$plusargs("standin_latency=%d", latency_max)) begin
      latency_max = 30;
    end
    if (!$value$plusargs("standin_beat_gap=%d", beat_gap_max)) begin
      beat_gap_max = 0;
    end
  end

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        cycle    = 0;
        rsp_hold = 1'b0;
        dat_hold = 1'b0;
        actions.delete();
        grants.delete();
        rsp_queue.delete();
        dat_queue.delete();
        memory.delete();
        for (int index = 0; index < Entries; index++) begin
          entry[index].kind = ENTRY_FREE;
        end
      end else begin
        cycle++;
        if (fab_slc_req_valid && slc_fab_req_ready) begin
          take_request(fab_slc_req);
        end
        if (fab_slc_dat_valid && slc_fab_dat_ready) begin
          take_data(fab_slc_dat.dat);
        end
        if (fab_slc_rsp_valid && slc_fab_rsp_ready
          && (fab_slc_rsp.rsp.opcode == RSPI_COMP_ACK)) begin
          entry[int'(fab_slc_rsp.rsp.htid[ENTRY_WIDTH-1:0])].kind = ENTRY_FREE;
        end
        if (slc_fab_rsp_valid && fab_slc_rsp_ready) begin
          void'(rsp_queue.pop_front());
        end
        if (slc_fab_dat_valid && fab_slc_dat_ready) begin
          void'(dat_queue.pop_front());
        end
        rsp_hold = slc_fab_rsp_valid && !fab_slc_rsp_ready;
        dat_hold = slc_fab_dat_valid && !fab_slc_dat_ready;

        // Actions fall due in any order
        for (int index = actions.size() - 1; index >= 0; index--) begin
          if (actions[index].due <= cycle) begin
            if (actions[index].is_data) begin
              dat_queue.push_back(actions[index].dat);
            end else begin
              rsp_queue.push_back(actions[index].rsp);
            end
            actions.delete(index);
          end
        end
        // A credit grant follows its retry after a while, oldest first
        if ((grants.size() != 0) && (urand(8) == 0)) begin
          lhn_rspo_msg_t grant;
          int            code;
          code                  = grants.pop_front();
          grant                 = '0;
          grant.rsp.opcode      = RSPO_CRD_GRANT;
          grant.rsp.slice       = strap_slice_id;
          grant.rsp.retry_class = lhn_retry_class_e'(code % 2);
          grant.tgt_port        = PORT_ID_WIDTH'(code / 2);
          actions.push_back('{due: cycle + 4, rsp: grant, is_data: 1'b0, dat: '0});
        end
      end
    end

  initial
    forever begin
      @(negedge clk);
      slc_fab_req_ready <= rst_n && (cycle > init_cycles) && (free_entry() >= 0) && (urand(8) != 0);
      slc_fab_rsp_valid <= (rsp_queue.size() != 0) && (rsp_hold || (urand(8) != 0));
      slc_fab_dat_valid <= (dat_queue.size() != 0) && (dat_hold || (urand(8) != 0));
      if (rsp_queue.size() != 0) begin
        slc_fab_rsp <= rsp_queue[0];
      end
      if (dat_queue.size() != 0) begin
        slc_fab_dat <= dat_queue[0];
      end
    end

  assign slc_fab_rsp_ready         = 1'b1;
  assign slc_fab_dat_ready         = 1'b1;
  assign slc_fab_snp_valid         = 1'b0;
  assign slc_fab_snp               = '0;

  assign slc_mem_aw_valid          = 1'b0;
  assign slc_mem_aw                = '0;
  assign slc_mem_w_valid           = 1'b0;
  assign slc_mem_w                 = '0;
  assign slc_mem_b_ready           = 1'b1;
  assign slc_mem_ar_valid          = 1'b0;
  assign slc_mem_ar                = '0;
  assign slc_mem_r_ready           = 1'b1;

  assign slc_cfg_status.init_done  = rst_n && (cycle > init_cycles);
  assign slc_cfg_status.inj_done   = 1'b0;
  assign slc_cfg_status.maint_busy = 1'b0;
  assign slc_cfg_status.maint_done = 1'b1;
  assign slc_cfg_status.maint_walked = '0;
  assign slc_cfg_event             = '0;

endmodule
