// ============================================================================
// jl2_hn_pipe_decide.v : H2 transaction table and snoop filter update
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_pipe_decide #(
    parameter NCACHES = 64,
    // Derived widths, never overridden
    parameter NODE_W  = (NCACHES > 1) ? $clog2(NCACHES) : 1
) (
    // Update pass
    input              upd,
    input              upd_clear_owner,
    input              upd_remove,
    input [NODE_W-1:0] upd_node,

    // Request
    input [       2:0] op,
    input [NODE_W-1:0] req_node,
    input              retain,
    input              bad,

    // Snoop filter entry of the line
    input               hit,
    input [NCACHES-1:0] present,
    input               own_valid,
    input [ NODE_W-1:0] owner,

    // Plan
    output reg               take_tracker,
    output reg               need_way,
    output reg               write,
    output reg               touch,
    output reg               entry_valid,
    output reg [NCACHES-1:0] entry_present,
    output reg               entry_own_valid,
    output reg [ NODE_W-1:0] entry_owner,
    output reg [        2:0] kind,
    output reg [NCACHES-1:0] snp_list,
    output reg               snp_op,
    output reg               mem_rd,
    output reg               mem_rd_nodata,
    output reg [        2:0] state,
    output reg [        2:0] state_dirty,
    output reg               owner_upd,
    output reg [ NODE_W-1:0] alloc_owner,
    output reg               alloc_retain
);

  // Allocation kinds
  localparam [2:0] KIND_GRANT = 3'd0;
  localparam [2:0] KIND_UPGRADE = 3'd1;
  localparam [2:0] KIND_WB_KEEP = 3'd2;
  localparam [2:0] KIND_WB_DROP = 3'd3;
  localparam [2:0] KIND_BAD_GRANT = 3'd4;
  localparam [2:0] KIND_BAD_UPGRADE = 3'd5;

  localparam [NCACHES-1:0] ONE = {{(NCACHES - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Holders
  // ==========================================================================
  // Node indices at or above NCACHES shift out and match no bit
  wire [NCACHES-1:0] req_bit = ONE << req_node;
  wire [NCACHES-1:0] owner_bit = ONE << owner;
  wire [NCACHES-1:0] upd_bit = ONE << upd_node;
  wire [NCACHES-1:0] others = present & ~req_bit;
  wire [NCACHES-1:0] without_upd = present & ~(upd_remove ? upd_bit : {NCACHES{1'b0}});
  wire               listed = |(present & req_bit);
  wire               any_other = |others;
  wire               owner_is_req = own_valid && (owner == req_node);
  wire               owner_other = own_valid && (owner != req_node);

  // ==========================================================================
  // Table
  // ==========================================================================
  always @(*) begin
    take_tracker    = 1'b0;
    need_way        = 1'b0;
    write           = 1'b0;
    touch           = 1'b0;
    entry_valid     = hit;
    entry_present   = present;
    entry_own_valid = own_valid;
    entry_owner     = owner;
    kind            = KIND_GRANT;
    snp_list        = {NCACHES{1'b0}};
    snp_op          = `JL2_HN_SNP_INV;
    mem_rd          = 1'b0;
    mem_rd_nodata   = 1'b0;
    state           = `JL2_HN_ST_I;
    state_dirty     = `JL2_HN_ST_I;
    owner_upd       = 1'b0;
    alloc_owner     = req_node;
    alloc_retain    = 1'b0;

    if (upd) begin
      // Owner correction or removal by the tracker
      write           = hit;
      entry_present   = without_upd;
      entry_own_valid = own_valid && !upd_clear_owner && !(upd_remove && (owner == upd_node));
      entry_valid     = |without_upd;

    end else if (bad) begin
      // Unservable requests, answered in state I
      case (op)
        `JL2_HN_REQ_RS, `JL2_HN_REQ_RU: begin
          take_tracker = 1'b1;
          kind         = KIND_BAD_GRANT;
        end
        `JL2_HN_REQ_UPG: begin
          take_tracker = 1'b1;
          kind         = KIND_BAD_UPGRADE;
        end
        `JL2_HN_REQ_WB: begin
          take_tracker = 1'b1;
          kind         = KIND_WB_DROP;
        end
        default: ;
      endcase

    end else begin
      case (op)
        `JL2_HN_REQ_RS: begin
          take_tracker  = 1'b1;
          need_way      = !hit;
          write         = 1'b1;
          touch         = 1'b1;
          entry_valid   = 1'b1;
          entry_present = present | req_bit;
          if (!any_other) begin
            // No other holder, so E and owner
            mem_rd          = 1'b1;
            state           = `JL2_HN_ST_E;
            state_dirty     = `JL2_HN_ST_E;
            entry_present   = req_bit;
            entry_own_valid = 1'b1;
            entry_owner     = req_node;
          end else if (!owner_other) begin
            mem_rd          = 1'b1;
            state           = `JL2_HN_ST_S;
            state_dirty     = `JL2_HN_ST_S;
            entry_own_valid = 1'b0;
          end else begin
            // Owner snooped, kept until its answer says otherwise
            snp_list      = owner_bit;
            snp_op        = `JL2_HN_SNP_SHARED;
            mem_rd_nodata = 1'b1;
            state         = `JL2_HN_ST_S;
            state_dirty   = `JL2_HN_ST_S;
            owner_upd     = 1'b1;
            alloc_owner   = owner;
          end
        end

        `JL2_HN_REQ_RU, `JL2_HN_REQ_UPG: begin
          take_tracker    = 1'b1;
          need_way        = !hit;
          write           = 1'b1;
          touch           = 1'b1;
          entry_valid     = 1'b1;
          entry_present   = req_bit;
          entry_own_valid = 1'b1;
          entry_owner     = req_node;
          snp_list        = others;
          snp_op          = `JL2_HN_SNP_INV;
          state_dirty     = `JL2_HN_ST_M;
          if ((op == `JL2_HN_REQ_UPG) && listed) begin
            // A listed owner upgrading holds O
            kind  = KIND_UPGRADE;
            state = owner_is_req ? `JL2_HN_ST_M : `JL2_HN_ST_E;
          end else begin
            mem_rd        = !owner_other;
            mem_rd_nodata = owner_other;
            state         = `JL2_HN_ST_E;
          end
        end

        `JL2_HN_REQ_WB: begin
          take_tracker = 1'b1;
          if (hit && owner_is_req) begin
            kind         = KIND_WB_KEEP;
            alloc_retain = retain;
            if (!retain) begin
              write           = 1'b1;
              entry_present   = others;
              entry_own_valid = 1'b0;
              entry_valid     = |others;
            end
          end else begin
            kind = KIND_WB_DROP;
          end
        end

        `JL2_HN_REQ_EVC: begin
          if (hit && listed) begin
            write           = 1'b1;
            entry_present   = others;
            entry_own_valid = own_valid && !owner_is_req;
            entry_valid     = |others;
          end
        end

        default: ;
      endcase
    end
  end

endmodule
