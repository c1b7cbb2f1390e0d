// ============================================================================
// jl2_replay_q_chk.sv : replay queue assertions
// ============================================================================
`include "jl2_defs.vh"

module jl2_replay_q_chk #(
    parameter int DEPTH       = `JL2_REPLAY_DEPTH,
    parameter int RQ_W        = $clog2(`JL2_REPLAY_DEPTH),
    parameter int PADDR_WIDTH = 48
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rsv_ok,
    input logic [       RQ_W-1:0] rsv_idx,
    input logic                   rsv_take,
    input logic                   iss_valid,
    input logic [       RQ_W-1:0] iss_idx,
    input logic                   iss_token,
    input logic                   iss_grant,
    input logic                   fin_valid,
    input logic [       RQ_W-1:0] fin_idx,
    input logic                   fin_token,
    input logic [            1:0] slot_reg      [DEPTH],
    input logic [      DEPTH-1:0] older_reg     [DEPTH],
    input logic [      DEPTH-1:0] same_line_reg [DEPTH],
    input logic                   token_busy_reg,
    input logic [PADDR_WIDTH-1:2] addr_reg      [DEPTH],
    input logic [PADDR_WIDTH-1:0] park_addr,
    input logic [      DEPTH-1:0] park_same_reg
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_RESV = 2'd1;
  localparam logic [1:0] SLOT_WAIT = 2'd2;
  localparam logic [1:0] SLOT_FLIGHT = 2'd3;

  // Cycles a slot spends between its P0 grant and its P3 outcome
  localparam int P3_AGE = 2;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_take |-> (rsv_ok && slot_reg[rsv_idx] == SLOT_FREE));

  a_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid |-> (slot_reg[iss_idx] == SLOT_WAIT));

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) iss_grant |-> iss_valid);

  a_take_or_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(iss_grant && rsv_take));

  a_fin_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid |-> (slot_reg[fin_idx] == SLOT_RESV || slot_reg[fin_idx] == SLOT_FLIGHT));

  a_token_single :
  assert property (@(posedge clk) disable iff (!rst_n) (iss_grant && iss_token) |-> !token_busy_reg);

  a_token_fin :
  assert property (@(posedge clk) disable iff (!rst_n) (fin_valid && fin_token) |-> token_busy_reg);

  // --------------------------------------------------------------------------
  // Every slot in the pipe comes back at P3, parking never fails
  // --------------------------------------------------------------------------
  logic [DEPTH-1:0][2:0] pipe_age;
  always_ff @(posedge clk) begin
    for (int a = 0; a < DEPTH; a++) begin
      if (!rst_n || !(slot_reg[a] == SLOT_RESV || slot_reg[a] == SLOT_FLIGHT)) pipe_age[a] <= '0;
      else if (pipe_age[a] != 3'd7) pipe_age[a] <= pipe_age[a] + 3'd1;
    end
  end

  for (genvar g = 0; g < DEPTH; g++) begin : g_slot
    a_back_at_p3 :
    assert property (@(posedge clk) disable iff (!rst_n)
        (slot_reg[g] == SLOT_RESV || slot_reg[g] == SLOT_FLIGHT) |->
        int'(pipe_age[g]) < P3_AGE || (fin_valid && fin_idx == g));
  end

  // --------------------------------------------------------------------------
  // Age order is total over occupied slots
  // --------------------------------------------------------------------------
  logic age_bad;
  always_comb begin
    age_bad = 1'b0;
    for (int a = 0; a < DEPTH; a++) begin
      for (int b = 0; b < DEPTH; b++) begin
        if (a != b && slot_reg[a] != SLOT_FREE && slot_reg[b] != SLOT_FREE &&
            older_reg[a][b] == older_reg[b][a])
          age_bad = 1'b1;
      end
    end
  end

  a_age_total :
  assert property (@(posedge clk) disable iff (!rst_n) !age_bad);

  // Lines known in both directions
  logic line_bad;
  always_comb begin
    line_bad = 1'b0;
    for (int a = 0; a < DEPTH; a++) begin
      for (int b = 0; b < DEPTH; b++) begin
        if (slot_reg[a] == SLOT_WAIT && slot_reg[b] == SLOT_WAIT &&
            same_line_reg[a][b] != same_line_reg[b][a])
          line_bad = 1'b1;
      end
    end
  end

  a_line_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n) !line_bad);

  // --------------------------------------------------------------------------
  // Carried line compare equals a direct compare at P3
  // --------------------------------------------------------------------------
  logic [DEPTH-1:0] park_same_direct;
  always_comb begin
    for (int a = 0; a < DEPTH; a++)
    park_same_direct[a] = (addr_reg[a][PADDR_WIDTH-1:6] == park_addr[PADDR_WIDTH-1:6]);
  end

  a_park_same :
  assert property (@(posedge clk) disable iff (!rst_n) park_same_reg == park_same_direct);

endmodule

bind jl2_replay_q jl2_replay_q_chk #(.PADDR_WIDTH(PADDR_WIDTH)) u_replay_q_chk (.*);
