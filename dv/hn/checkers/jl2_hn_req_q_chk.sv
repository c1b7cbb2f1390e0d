// ============================================================================
// jl2_hn_req_q_chk.sv : request queue assertions
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_req_q_chk #(
    parameter int REQ_DEPTH     = 15,
    parameter int PADDR_WIDTH   = 48,
    parameter int SLICE_BITS    = 6,
    parameter int LINE_W        = PADDR_WIDTH - 6,
    parameter int SLOT_W        = $clog2(REQ_DEPTH),
    // Cycles a reservation may stay with one request
    parameter int RESERVE_BOUND = 4096
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req_in_valid,
    input logic                 req_slot_free,
    input logic [          3:0] bank_busy,
    input logic                 offer_valid,
    input logic                 offer_ready,
    input logic [   SLOT_W-1:0] offer_slot,
    input logic [   LINE_W-1:0] offer_line,
    input logic                 h3_valid,
    input logic [   SLOT_W-1:0] h3_slot,
    input logic [REQ_DEPTH-1:0] reserve_younger,
    input logic [          3:0] req_count,
    input logic [REQ_DEPTH-1:0] valid_reg,
    input logic [REQ_DEPTH-1:0] issued_reg,
    input logic [REQ_DEPTH-1:0] short_reg,
    input logic [REQ_DEPTH-1:0] older_reg      [REQ_DEPTH]
);

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) req_count <= 4'(REQ_DEPTH));

  a_count_valid :
  assert property (@(posedge clk) disable iff (!rst_n) req_count == 4'($countones(valid_reg)));

  a_no_arrival_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) req_in_valid |-> !(&valid_reg));

  // --------------------------------------------------------------------------
  // Offer and outcome
  // --------------------------------------------------------------------------
  a_offer_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid |-> (valid_reg[offer_slot] && !issued_reg[offer_slot]));

  a_offer_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid |-> !bank_busy[offer_line[SLICE_BITS+:2]]);

  a_result_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      h3_valid |-> (valid_reg[h3_slot] && issued_reg[h3_slot]));

  a_free_on_result :
  assert property (@(posedge clk) disable iff (!rst_n) req_slot_free |-> h3_valid);

  // --------------------------------------------------------------------------
  // Reservation
  // --------------------------------------------------------------------------
  // The holder is the oldest entry that lost for resources
  logic [REQ_DEPTH-1:0] holder;
  logic [REQ_DEPTH-1:0] younger;
  logic                 holder_any;
  always_comb begin
    holder_any = |(short_reg & valid_reg);
    for (int e = 0; e < REQ_DEPTH; e++)
    holder[e] = short_reg[e] && valid_reg[e] && !(|(short_reg & valid_reg & older_reg[e]));
    for (int e = 0; e < REQ_DEPTH; e++) younger[e] = valid_reg[e] && |(older_reg[e] & holder);
  end

  a_younger_of_holder :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_younger == younger);

  a_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(holder) == (holder_any ? 1 : 0));

  // The holder allocates within the bound
  int                   reserve_age;
  logic [REQ_DEPTH-1:0] holder_last;
  always_ff @(posedge clk) begin
    if (!rst_n || !holder_any || holder != holder_last) reserve_age <= 0;
    else if (reserve_age < RESERVE_BOUND) reserve_age <= reserve_age + 1;
    holder_last <= holder;
  end

  a_reserve_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_age < RESERVE_BOUND);

  // Offers reach H3 three cycles later
  a_taken_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      (offer_valid && offer_ready) |-> ##3 (h3_valid && h3_slot == $past(
      offer_slot, 3
  )));

endmodule

bind jl2_hn_req_q jl2_hn_req_q_chk #(
    .REQ_DEPTH  (REQ_DEPTH),
    .PADDR_WIDTH(PADDR_WIDTH),
    .SLICE_BITS (SLICE_BITS)
) u_req_q_chk (.*);
