// ============================================================================
// jl2_core_if.v : core request queue, response buffer and fence
// ============================================================================
`include "jl2_defs.vh"

module jl2_core_if #(
    parameter PADDR_WIDTH = 48,
    parameter LINE_W      = PADDR_WIDTH - `JL2_LINE_OFFSET
) (
    input clk,
    input rst_n,

    input init_done,

    // Core request port
    input                        s_core_req_valid,
    output                       s_core_req_ready,
    input  [      `JL2_OP_W-1:0] s_core_req_op,
    input  [ `JL2_CORE_ID_W-1:0] s_core_req_id,
    input  [    PADDR_WIDTH-1:0] s_core_req_addr,
    input  [    `JL2_SIZE_W-1:0] s_core_req_size,
    input  [ `JL2_BEAT_BITS-1:0] s_core_req_wdata,
    input  [`JL2_BEAT_BYTES-1:0] s_core_req_wstrb,
    input  [     `JL2_AMO_W-1:0] s_core_req_amo,

    // Core response port
    output                      s_core_rsp_valid,
    input                       s_core_rsp_ready,
    output [`JL2_CORE_ID_W-1:0] s_core_rsp_id,
    output [    `JL2_RSP_W-1:0] s_core_rsp_status,
    output [`JL2_BEAT_BITS-1:0] s_core_rsp_data,
    output                      s_core_rsp_beat,
    output                      s_core_rsp_last,

    // Line-loss notice
    output              m_core_inv_valid,
    output [LINE_W-1:0] m_core_inv_line,

    // Requests to P0
    output                       creq_valid,
    output [      `JL2_OP_W-1:0] creq_op,
    output [ `JL2_CORE_ID_W-1:0] creq_id,
    output [    PADDR_WIDTH-1:0] creq_addr,
    output [    `JL2_SIZE_W-1:0] creq_size,
    output [ `JL2_BEAT_BITS-1:0] creq_wdata,
    output [`JL2_BEAT_BYTES-1:0] creq_wstrb,
    output [     `JL2_AMO_W-1:0] creq_amo,
    output                       creq_next_valid,
    output [      `JL2_OP_W-1:0] creq_next_op,
    output [ `JL2_CORE_ID_W-1:0] creq_next_id,
    output [    PADDR_WIDTH-1:0] creq_next_addr,
    output [    `JL2_SIZE_W-1:0] creq_next_size,
    output [ `JL2_BEAT_BITS-1:0] creq_next_wdata,
    output [`JL2_BEAT_BYTES-1:0] creq_next_wstrb,
    output [     `JL2_AMO_W-1:0] creq_next_amo,
    input                        creq_grant,

    // Response slots and P4 responses
    output [               4:1] rsp_free,
    input  [               1:0] rsp_reserve,
    input  [               1:0] rsp_release,
    input                       rsp_valid,
    input  [`JL2_CORE_ID_W-1:0] rsp_id,
    input  [    `JL2_RSP_W-1:0] rsp_status,
    input  [`JL2_BEAT_BITS-1:0] rsp_data,
    input                       rsp_beat,
    input                       rsp_last,
    input                       rsp2_valid,
    input  [`JL2_BEAT_BITS-1:0] rsp2_data,
    input                       rsp2_beat,

    // Line loss from P3
    input              inv_valid,
    input [LINE_W-1:0] inv_line,

    // Fence and invalidation queue
    output iq_mark,
    output fence_wait,
    input  iq_marked_pending,

    // Status
    output [5:0] outstanding
);

  // --------------------------------------------------------------------------
  // Sizes and encodings
  // --------------------------------------------------------------------------
  localparam QUEUE_DEPTH = `JL2_CREQ_DEPTH;
  localparam RSPQ_DEPTH = `JL2_RSPQ_DEPTH;
  localparam RSPQ_PTR_W = $clog2(RSPQ_DEPTH);
  localparam RSPQ_CNT_W = RSPQ_PTR_W + 1;
  localparam RSPQ_HALF = RSPQ_DEPTH / 2;
  localparam RSPQ_ROW_W = RSPQ_PTR_W - 1;
  localparam [RSPQ_CNT_W-1:0] RSPQ_ONE = 1;
  localparam BEAT_W = `JL2_BEAT_BITS;
  localparam STRB_W = `JL2_BEAT_BYTES;
  localparam ID_W = `JL2_CORE_ID_W;
  localparam OUT_W = 6;

  // Response entry {id, status, beat, last, data}
  localparam RSP_ENTRY_W = ID_W + `JL2_RSP_W + 2 + BEAT_W;

  // Request entry {kind, op, id, addr, size, wdata, wstrb, amo}
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_PIPE = 2'd0;
  localparam [KIND_W-1:0] KIND_ERROR = 2'd1;
  localparam [KIND_W-1:0] KIND_FENCE = 2'd2;
  localparam FIELDS_W = `JL2_OP_W + ID_W + PADDR_WIDTH + `JL2_SIZE_W + BEAT_W + STRB_W + `JL2_AMO_W;
  localparam REQ_W = KIND_W + FIELDS_W;

  // Fence sequence
  localparam FENCE_W = 3;
  localparam [FENCE_W-1:0] FENCE_IDLE = 3'd0;
  localparam [FENCE_W-1:0] FENCE_MARK = 3'd1;
  localparam [FENCE_W-1:0] FENCE_SETTLE = 3'd2;
  localparam [FENCE_W-1:0] FENCE_WAIT = 3'd3;
  localparam [FENCE_W-1:0] FENCE_ANSWER = 3'd4;

  // ==========================================================================
  // Request decode
  // ==========================================================================
  reg [KIND_W-1:0] in_kind;
  reg [STRB_W-1:0] in_wstrb;
  wire [4:0] in_offset = s_core_req_addr[4:0];
  wire in_size_word = (s_core_req_size == `JL2_SIZE_4);
  wire in_size_dword = (s_core_req_size == `JL2_SIZE_8);
  wire in_atomic_size = in_size_word | in_size_dword;
  wire in_atomic_aligned = in_size_word ? (in_offset[1:0] == 2'd0) : (in_offset[2:0] == 3'd0);
  wire [STRB_W-1:0] in_atomic_strb = in_size_dword ? ({{(STRB_W - 8) {1'b0}}, 8'hFF} << in_offset) :
      ({{(STRB_W - 4) {1'b0}}, 4'hF} << in_offset);

  always @(*) begin
    in_kind  = KIND_PIPE;
    in_wstrb = {STRB_W{1'b0}};
    case (s_core_req_op)
      `JL2_OP_LOAD: begin
        if (!((s_core_req_size == `JL2_SIZE_32) || (s_core_req_size == `JL2_SIZE_64)) ||
            (in_offset != 5'd0)) begin
          in_kind = KIND_ERROR;
        end
      end
      `JL2_OP_STORE: begin
        in_wstrb = s_core_req_wstrb;
        if ((in_offset != 5'd0) || (s_core_req_wstrb == {STRB_W{1'b0}})) begin
          in_kind = KIND_ERROR;
        end
      end
      `JL2_OP_AMO: begin
        in_wstrb = in_atomic_strb;
        if (!in_atomic_size || !in_atomic_aligned || (s_core_req_amo > `JL2_AMO_MAXU)) begin
          in_kind = KIND_ERROR;
        end
      end
      `JL2_OP_SC: begin
        in_wstrb = in_atomic_strb;
        if (!in_atomic_size || !in_atomic_aligned) begin
          in_kind = KIND_ERROR;
        end
      end
      `JL2_OP_LR: begin
        if (!in_atomic_size || !in_atomic_aligned) begin
          in_kind = KIND_ERROR;
        end
      end
      `JL2_OP_PREFETCH_W, `JL2_OP_CLEAN, `JL2_OP_INVAL: begin
      end
      `JL2_OP_FENCE: begin
        in_kind = KIND_FENCE;
      end
      default: begin
        in_kind = KIND_ERROR;
      end
    endcase
  end

  wire [REQ_W-1:0] in_entry = {
    in_kind,
    s_core_req_op,
    s_core_req_id,
    s_core_req_addr,
    s_core_req_size,
    s_core_req_wdata,
    in_wstrb,
    s_core_req_amo
  };

  // ==========================================================================
  // Input queue
  // ==========================================================================
  reg [REQ_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [1:0] queue_count_reg;
  reg [1:0] queue_count_next;
  reg ready_reg;
  reg fence_pending_reg;
  reg fence_pending_next;
  reg [FENCE_W-1:0] fence_state_reg;
  reg [FENCE_W-1:0] fence_state_next;
  reg [OUT_W-1:0] in_flight_reg;
  reg [OUT_W-1:0] in_flight_next;
  reg [OUT_W-1:0] outstanding_reg;
  reg [OUT_W-1:0] outstanding_next;

  wire accept = s_core_req_valid & s_core_req_ready;
  wire queue_empty = (queue_count_reg == 2'd0);
  wire [REQ_W-1:0] head_entry = queue_reg[0];
  wire [KIND_W-1:0] head_kind = head_entry[REQ_W-1:REQ_W-KIND_W];
  wire head_error = ~queue_empty & (head_kind == KIND_ERROR);
  wire head_fence = ~queue_empty & (head_kind == KIND_FENCE);

  // An empty queue passes the request straight to P0 in the acceptance cycle.
  wire bypass = queue_empty;
  wire [FIELDS_W-1:0] pipe_fields = bypass ? in_entry[FIELDS_W-1:0] : head_entry[FIELDS_W-1:0];
  wire pipe_valid = bypass ? (accept & (in_kind == KIND_PIPE)) : (head_kind == KIND_PIPE);

  assign creq_valid = pipe_valid;
  assign {creq_op, creq_id, creq_addr, creq_size, creq_wdata, creq_wstrb, creq_amo} = pipe_fields;

  // The grant arrives registered, one cycle after P0 took the head, so every
  // request is queued and a granted head is popped a cycle late. P0 reads
  // the entry behind the head in that cycle, which is the second entry or
  // the request accepted now.
  wire [REQ_W-1:0] next_entry = (queue_count_reg == 2'd2) ? queue_reg[1] : in_entry;
  wire [KIND_W-1:0] next_kind = next_entry[REQ_W-1:REQ_W-KIND_W];
  wire next_present = (queue_count_reg == 2'd2) | ((queue_count_reg == 2'd1) & accept);

  assign creq_next_valid = next_present & (next_kind == KIND_PIPE);
  assign {creq_next_op, creq_next_id, creq_next_addr, creq_next_size, creq_next_wdata,
          creq_next_wstrb, creq_next_amo} = next_entry[FIELDS_W-1:0];

  // Own answers: ERROR at the head, or the FENCE at the end of its sequence
  wire own_slot;
  wire own_error = head_error & own_slot;
  wire own_fence = head_fence & (fence_state_reg == FENCE_ANSWER) & own_slot;
  wire own_valid = own_error | own_fence;

  wire pop = creq_grant | own_valid;
  wire push = accept;

  always @(*) begin
    queue_count_next   = queue_count_reg + {1'b0, push} - {1'b0, pop};
    fence_pending_next = (fence_pending_reg & ~own_fence) | (accept & (in_kind == KIND_FENCE));
  end

  always @(posedge clk) begin
    if (pop) begin
      queue_reg[0] <= (queue_count_reg == 2'd2) ? queue_reg[1] : in_entry;
      if (push) begin
        queue_reg[1] <= in_entry;
      end
    end else if (push) begin
      if (queue_empty) begin
        queue_reg[0] <= in_entry;
      end else begin
        queue_reg[1] <= in_entry;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg   <= 2'd0;
      ready_reg         <= 1'b0;
      fence_pending_reg <= 1'b0;
    end else begin
      queue_count_reg   <= queue_count_next;
      ready_reg         <= init_done & (queue_count_next < QUEUE_DEPTH) & ~fence_pending_next;
      fence_pending_reg <= fence_pending_next;
    end
  end

  // Ready is forced low while reset is asserted, so no request is taken by
  // logic that is being reset.
  assign s_core_req_ready = ready_reg & rst_n;

  // ==========================================================================
  // Fence sequence
  // ==========================================================================
  wire pipe_done = (rsp_valid & rsp_last) | rsp2_valid;

  always @(*) begin
    fence_state_next = fence_state_reg;
    case (fence_state_reg)
      FENCE_IDLE: begin
        if (head_fence && (in_flight_reg == {OUT_W{1'b0}})) begin
          fence_state_next = FENCE_MARK;
        end
      end
      FENCE_MARK: begin
        fence_state_next = FENCE_SETTLE;
      end
      FENCE_SETTLE: begin
        fence_state_next = FENCE_WAIT;
      end
      FENCE_WAIT: begin
        if (!iq_marked_pending) begin
          fence_state_next = FENCE_ANSWER;
        end
      end
      FENCE_ANSWER: begin
        if (own_fence) begin
          fence_state_next = FENCE_IDLE;
        end
      end
      default: begin
        fence_state_next = FENCE_IDLE;
      end
    endcase
  end

  always @(*) begin
    in_flight_next = in_flight_reg + {{(OUT_W - 1) {1'b0}}, creq_grant} -
        {{(OUT_W - 1) {1'b0}}, pipe_done};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_state_reg <= FENCE_IDLE;
      in_flight_reg   <= {OUT_W{1'b0}};
    end else begin
      fence_state_reg <= fence_state_next;
      in_flight_reg   <= in_flight_next;
    end
  end

  assign iq_mark = (fence_state_reg == FENCE_MARK);
  assign fence_wait = (fence_state_reg == FENCE_MARK) | (fence_state_reg == FENCE_SETTLE) |
      (fence_state_reg == FENCE_WAIT);

  // ==========================================================================
  // Response buffer and port register
  // ==========================================================================
  reg [RSPQ_PTR_W-1:0] rspq_wr_ptr_reg;
  reg [RSPQ_PTR_W-1:0] rspq_rd_ptr_reg;
  reg [RSPQ_CNT_W-1:0] rspq_count_reg;
  reg [RSPQ_CNT_W-1:0] rspq_count_next;
  reg [RSPQ_CNT_W-1:0] reserved_reg;
  reg [RSPQ_CNT_W-1:0] reserved_next;
  reg [5:1] free_reg;
  reg [5:1] free_next;
  reg port_valid_reg;
  reg [RSP_ENTRY_W-1:0] port_entry_reg;
  reg head_bypass_reg;
  reg [RSP_ENTRY_W-1:0] bypass_entry_reg;

  wire [RSP_ENTRY_W-1:0] own_entry = {
    head_entry[REQ_W-KIND_W-`JL2_OP_W-1-:ID_W],
    own_error ? `JL2_RSP_ERROR : `JL2_RSP_OKAY,
    1'b0,
    1'b1,
    {BEAT_W{1'b0}}
  };
  wire [RSP_ENTRY_W-1:0] rsp_entry = {rsp_id, rsp_status, rsp_beat, rsp_last, rsp_data};
  wire [RSP_ENTRY_W-1:0] rsp2_entry = {rsp_id, rsp_status, rsp2_beat, 1'b1, rsp2_data};

  // Own answers take a slot only when three are free after the reservation
  // arriving now, because P0 can reserve two more in the same cycle, and
  // never beside a two-beat response.
  wire own_free = (rsp_reserve == 2'd0) ? free_reg[3] : (rsp_reserve == 2'd1) ? free_reg[4] :
      free_reg[5];
  assign own_slot = own_free & ~(rsp_valid & rsp2_valid);

  // New beats of this cycle in order
  wire                   new0_valid = rsp_valid | own_valid;
  wire [RSP_ENTRY_W-1:0] new0_entry = rsp_valid ? rsp_entry : own_entry;
  wire                   new1_valid = rsp_valid & (rsp2_valid | own_valid);
  wire [RSP_ENTRY_W-1:0] new1_entry = rsp2_valid ? rsp2_entry : own_entry;

  wire                   port_free = ~port_valid_reg | s_core_rsp_ready;
  wire                   rspq_empty = (rspq_count_reg == {RSPQ_CNT_W{1'b0}});
  wire                   rspq_pop = port_free & ~rspq_empty;
  wire                   port_take_new = port_free & rspq_empty & new0_valid;

  // Buffer writes: both new beats, or only the second when the first goes
  // straight to the port
  wire                   write0 = port_take_new ? new1_valid : new0_valid;
  wire [RSP_ENTRY_W-1:0] write0_entry = port_take_new ? new1_entry : new0_entry;
  wire                   write1 = ~port_take_new & new1_valid;

  wire [            1:0] beats_in = {1'b0, rsp_valid} + {1'b0, rsp2_valid};
  wire [            1:0] writes = {1'b0, write0} + {1'b0, write1};
  // The reservation arrives registered, one cycle after its grant, and P0
  // takes the grant in flight off these free counts itself. The slot count
  // is formed without the arriving reservation, which only selects among
  // compares made in advance.
  reg  [ RSPQ_CNT_W-1:0] unreserved_next;
  wire [ RSPQ_CNT_W-1:0] free_base = RSPQ_DEPTH[RSPQ_CNT_W-1:0] - unreserved_next - rspq_count_next;
  wire [            7:1] free_at_least;

  genvar k;
  generate
    for (k = 1; k <= 7; k = k + 1) begin : g_free
      localparam [RSPQ_CNT_W-1:0] LEVEL = k;
      assign free_at_least[k] = (free_base >= LEVEL);
    end
  endgenerate

  always @(*) begin
    case (rsp_reserve)
      2'd0:    free_next = free_at_least[5:1];
      2'd1:    free_next = free_at_least[6:2];
      default: free_next = free_at_least[7:3];
    endcase
  end

  always @(*) begin
    rspq_count_next = rspq_count_reg + {{(RSPQ_CNT_W - 2) {1'b0}}, writes} -
        {{(RSPQ_CNT_W - 1) {1'b0}}, rspq_pop};
    unreserved_next = reserved_reg - {{(RSPQ_CNT_W - 2) {1'b0}}, rsp_release} -
        {{(RSPQ_CNT_W - 2) {1'b0}}, beats_in};
    reserved_next = unreserved_next + {{(RSPQ_CNT_W - 2) {1'b0}}, rsp_reserve};
  end

  // --------------------------------------------------------------------------
  // Payload tiles, even and odd slots
  // --------------------------------------------------------------------------
  // Two beats of one cycle land in consecutive slots, so each tile takes at
  // most one write. The odd tile reads the row of the head or of the slot
  // after it, whichever is odd, and the even tile the other, so the head
  // after this cycle's pop is read without waiting on the port's ready.
  wire                   wr_odd = rspq_wr_ptr_reg[0];
  wire [ RSPQ_ROW_W-1:0] wr_row = rspq_wr_ptr_reg[RSPQ_PTR_W-1:1];
  wire [ RSPQ_ROW_W-1:0] wr_row_plus1 = wr_row + 1'b1;
  wire [ RSPQ_ROW_W-1:0] rd_row = rspq_rd_ptr_reg[RSPQ_PTR_W-1:1];
  wire [ RSPQ_ROW_W-1:0] rd_row_next = rd_row + {{(RSPQ_ROW_W - 1) {1'b0}}, rspq_rd_ptr_reg[0]};
  wire                   rspq_rd_en = ~rspq_empty;

  wire                   even_wr_en = wr_odd ? write1 : write0;
  wire [ RSPQ_ROW_W-1:0] even_wr_row = wr_odd ? wr_row_plus1 : wr_row;
  wire [RSP_ENTRY_W-1:0] even_wr_entry = wr_odd ? new1_entry : write0_entry;
  wire                   odd_wr_en = wr_odd ? write0 : write1;
  wire [RSP_ENTRY_W-1:0] odd_wr_entry = wr_odd ? write0_entry : new1_entry;
  wire [RSP_ENTRY_W-1:0] even_rd_entry;
  wire [RSP_ENTRY_W-1:0] odd_rd_entry;

  jl2_sram_1r1w #(
      .DEPTH(RSPQ_HALF),
      .WIDTH(RSP_ENTRY_W)
  ) u_rspq_even (
      .clk    (clk),
      .rd_en  (rspq_rd_en),
      .rd_addr(rd_row_next),
      .rd_data(even_rd_entry),
      .wr_en  (even_wr_en),
      .wr_addr(even_wr_row),
      .wr_data(even_wr_entry)
  );

  jl2_sram_1r1w #(
      .DEPTH(RSPQ_HALF),
      .WIDTH(RSP_ENTRY_W)
  ) u_rspq_odd (
      .clk    (clk),
      .rd_en  (rspq_rd_en),
      .rd_addr(rd_row),
      .rd_data(odd_rd_entry),
      .wr_en  (odd_wr_en),
      .wr_addr(wr_row),
      .wr_data(odd_wr_entry)
  );

  // --------------------------------------------------------------------------
  // Prefetched head
  // --------------------------------------------------------------------------
  // A slot written in the cycle it is read returns its old contents, so the
  // written beat is kept aside when it becomes the head. That happens only
  // when the queue is empty after this cycle's pop.
  wire rspq_drained = rspq_empty | ((rspq_count_reg == RSPQ_ONE) & rspq_pop);
  wire head_bypass_next = write0 & rspq_drained;
  wire [RSP_ENTRY_W-1:0] rspq_head_entry = head_bypass_reg ? bypass_entry_reg :
      rspq_rd_ptr_reg[0] ? odd_rd_entry : even_rd_entry;

  always @(posedge clk) begin
    if (head_bypass_next) begin
      bypass_entry_reg <= write0_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rspq_wr_ptr_reg <= {RSPQ_PTR_W{1'b0}};
      rspq_rd_ptr_reg <= {RSPQ_PTR_W{1'b0}};
      rspq_count_reg  <= {RSPQ_CNT_W{1'b0}};
      reserved_reg    <= {RSPQ_CNT_W{1'b0}};
      free_reg        <= 5'd0;
      port_valid_reg  <= 1'b0;
      head_bypass_reg <= 1'b0;
    end else begin
      rspq_wr_ptr_reg <= rspq_wr_ptr_reg + {{(RSPQ_PTR_W - 2) {1'b0}}, writes};
      rspq_rd_ptr_reg <= rspq_rd_ptr_reg + {{(RSPQ_PTR_W - 1) {1'b0}}, rspq_pop};
      rspq_count_reg  <= rspq_count_next;
      reserved_reg    <= reserved_next;
      free_reg        <= free_next;
      head_bypass_reg <= head_bypass_next;
      if (port_free) begin
        port_valid_reg <= rspq_pop | port_take_new;
      end
    end
  end

  always @(posedge clk) begin
    if (rspq_pop) begin
      port_entry_reg <= rspq_head_entry;
    end else if (port_take_new) begin
      port_entry_reg <= new0_entry;
    end
  end

  assign rsp_free = free_reg[4:1];

  assign s_core_rsp_valid = port_valid_reg & rst_n;
  assign {s_core_rsp_id, s_core_rsp_status, s_core_rsp_beat, s_core_rsp_last, s_core_rsp_data} =
      port_entry_reg;

  // ==========================================================================
  // Outstanding count and line-loss notice
  // ==========================================================================
  wire port_done = port_valid_reg & s_core_rsp_ready & s_core_rsp_last;

  always @(*) begin
    outstanding_next = outstanding_reg + {{(OUT_W - 1) {1'b0}}, accept} -
        {{(OUT_W - 1) {1'b0}}, port_done};
  end

  reg              inv_valid_reg;
  reg [LINE_W-1:0] inv_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUT_W{1'b0}};
      inv_valid_reg   <= 1'b0;
    end else begin
      outstanding_reg <= outstanding_next;
      inv_valid_reg   <= inv_valid;
    end
  end

  always @(posedge clk) begin
    if (inv_valid) begin
      inv_line_reg <= inv_line;
    end
  end

  assign outstanding = outstanding_reg;
  assign m_core_inv_valid = inv_valid_reg & rst_n;
  assign m_core_inv_line = inv_line_reg;

endmodule
