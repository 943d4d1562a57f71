// -----------------------------------------------------------------------------
// lhn_trk_alloc_chk.sv
// Bound assertions for the request stage and its hold
// -----------------------------------------------------------------------------

module lhn_trk_alloc_chk
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               init_done,
    input logic                               trk_fab_req_ready,
    input logic                               req_ready,
    input logic                               a1_valid,
    input logic                               a1_done,
    input logic                               a1_newcomer,
    input logic                               a1_hold,
    input logic                               a1_accept,
    input logic                               a1_retry,
    input logic                               a1_line_busy,
    input lhn_retry_class_e                   a1_class,
    input logic                               backlog_full_q,
    input logic             [NUM_CLASSES-1:0] class_live,
    input logic             [NUM_CLASSES-1:0] class_freed,
    input logic             [NUM_CLASSES-1:0] retry_queued,
    input logic             [NUM_CLASSES-1:0] hold_claim,
    input logic             [NUM_ENTRIES-1:0] pick_request
);

  // Cycles of the specification's hold bound and idle window
  localparam int unsigned HoldBound = 64;
  localparam int unsigned IdleWindow = 16;

  int unsigned held_cycles_q;
  int unsigned idle_cycles_q [NUM_CLASSES];

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Registered ready
  // ---------------------------------------------------------------------------

  a_req_ready_has_room :
  assert property (trk_fab_req_ready |-> req_ready)
  else $error("lhn_trk_alloc offered REQ ready with its buffer full");

  a_req_ready_exact :
  assert property (1'b1 |=> trk_fab_req_ready == ($past(init_done) && req_ready))
  else $error("lhn_trk_alloc REQ ready differs from the buffer's ready");

  // ---------------------------------------------------------------------------
  // Hold bound
  // ---------------------------------------------------------------------------

  // Held cycles of the request in the stage, counted apart from the design
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_cycles_q <= 0;
    end else if (!a1_valid || a1_done) begin
      held_cycles_q <= 0;
    end else if (a1_hold) begin
      held_cycles_q <= held_cycles_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        idle_cycles_q[class_index] <= 0;
      end
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (class_freed[class_index]) begin
          idle_cycles_q[class_index] <= 0;
        end else if (idle_cycles_q[class_index] < IdleWindow) begin
          idle_cycles_q[class_index] <= idle_cycles_q[class_index] + 1;
        end
      end
    end
  end

  a_hold_bound :
  assert property (a1_hold |-> held_cycles_q < HoldBound)
  else $error("lhn_trk_alloc held a request for more than %0d cycles", HoldBound);

  a_hold_newcomer_only :
  assert property (a1_hold |-> a1_valid && a1_newcomer)
  else $error("lhn_trk_alloc held a resend");

  a_hold_decides :
  assert property (a1_valid && a1_newcomer |-> $onehot({a1_hold, a1_accept, a1_retry}))
  else $error("lhn_trk_alloc request stage neither held, accepted nor retried a newcomer");

  // A hold for an entry needs an entry that can free without a request, and
  // a class that has freed an entry within the idle window
  a_hold_live :
  assert property (a1_hold && !backlog_full_q |-> class_live[a1_class] && !a1_line_busy)
  else $error("lhn_trk_alloc held a newcomer that only a resend could serve");

  a_hold_idle :
  assert property (a1_hold && !backlog_full_q |-> idle_cycles_q[a1_class] < IdleWindow)
  else $error("lhn_trk_alloc held a newcomer after %0d cycles without a free entry", IdleWindow);

  // A claim is the held newcomer's, and it takes any free entry of its class
  a_claim_held :
  assert property (|hold_claim |-> a1_valid && a1_newcomer && $past(a1_hold) && !$past(a1_done))
  else $error("lhn_trk_alloc claimed a class with no newcomer held");

  // An eviction takes a general entry only while no general request waits for its grant
  a_evict_borrow :
  assert property (a1_accept && a1_done && (a1_class == CLASS_EVICT) && |(pick_request & GENERAL_POOL)
                   |-> !retry_queued[CLASS_GENERAL])
  else $error("lhn_trk_alloc gave an eviction a general entry while general requests wait");

  a_claim_taken :
  assert property (hold_claim[a1_class] && (|pick_request) && retry_queued[a1_class]
                   |-> a1_accept && a1_done)
  else $error("lhn_trk_alloc claimed a free entry and left it");

endmodule

bind lhn_trk_alloc lhn_trk_alloc_chk u_lhn_trk_alloc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .trk_fab_req_ready(trk_fab_req_ready),
    .req_ready        (req_ready),
    .a1_valid         (a1_valid),
    .a1_done          (a1_done),
    .a1_newcomer      (a1_newcomer),
    .a1_hold          (a1_hold),
    .a1_accept        (a1_accept),
    .a1_retry         (a1_retry),
    .a1_line_busy     (a1_line_busy),
    .a1_class         (a1_class),
    .backlog_full_q   (backlog_full_q),
    .class_live       (class_live),
    .class_freed      (class_freed),
    .retry_queued     (retry_queued),
    .hold_claim       (hold_claim),
    .pick_request     (pick_request)
);
