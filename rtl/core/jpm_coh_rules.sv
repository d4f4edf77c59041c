// Snoop filter rule table

module jpm_coh_rules
  import jpm_pkg::*;
  import jpm_coh_pkg::*;
#(
    parameter  int FILTER_WAYS = 8,
    localparam int WAY_W       = FILTER_WAY_W
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           i_clk,
    input logic                           i_apply,
    input coh_req_t                       i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [COH_TAG_MAX_W-1:0] i_tag,
    input logic       [COH_TAG_MAX_W-1:0] i_wait_tag,
    input coh_way_t   [  FILTER_WAYS-1:0] i_ways,
    input logic       [        WAY_W-1:0] i_victim_ptr,
    input host_mask_t                     i_fail_stop,
    input logic                           i_lost,

    output coh_way_t   [FILTER_WAYS-1:0] o_ways,
    output coh_res_e                     o_res,
    output host_mask_t                   o_snoop,
    output host_mask_t                   o_poison,
    output host_mask_t                   o_snoop_excl,
    output logic       [      WAY_W-1:0] o_way,
    output logic                         o_victim_taken,
    output logic                         o_set_free
);

  localparam logic [WAY_W-1:0] LAST_WAY = WAY_W'(FILTER_WAYS - 1);

  logic [FILTER_WAYS-1:0] hit_vec;
  logic [FILTER_WAYS-1:0] free_vec;
  logic [(1 << WAY_W)-1:0] victim_vec;
  logic hit;
  logic [WAY_W-1:0] hit_way;
  logic free_any;
  logic [WAY_W-1:0] free_way;
  logic victim_any;
  logic [WAY_W-1:0] victim_way;
  coh_way_t entry;
  host_mask_t holders;
  host_mask_t requester;
  logic has_entry;
  logic excl_entry;
  logic [WAY_W-1:0] target_way;
  coh_way_t target;
  host_mask_t snoop_set;
  coh_res_e row_res;

  // Match the tag among valid ways
  always_comb begin
    hit_vec    = '0;
    free_vec   = '0;
    victim_vec = '0;
    for (int way = 0; way < FILTER_WAYS; way++) begin
      hit_vec[way]    = i_ways[way].valid && i_ways[way].tag == i_tag;
      free_vec[way]   = !i_ways[way].valid;
      victim_vec[way] = i_ways[way].valid && !i_ways[way].evict;
    end
  end

  // Find the hit and the lowest free way
  always_comb begin
    hit      = 1'b0;
    hit_way  = '0;
    free_any = 1'b0;
    free_way = '0;
    for (int way = FILTER_WAYS - 1; way >= 0; way--) begin
      if (hit_vec[way]) begin
        hit     = 1'b1;
        hit_way = WAY_W'(way);
      end
      if (free_vec[way]) begin
        free_any = 1'b1;
        free_way = WAY_W'(way);
      end
    end
  end

  // Pick the first victim at or after the pointer
  always_comb begin
    logic [WAY_W-1:0] way;
    victim_any = 1'b0;
    victim_way = '0;
    way = i_victim_ptr;
    for (int step = 0; step < FILTER_WAYS; step++) begin
      if (!victim_any && victim_vec[way]) begin
        victim_any = 1'b1;
        victim_way = way;
      end
      way = way == LAST_WAY ? '0 : way + 1'b1;
    end
  end

  // Evicting passes act on the reserved way, every other kind on the line's own way
  assign target_way = i_req.kind inside {CK_EVICT1, CK_EVICT2} ? i_req.way : hit_way;
  assign entry      = i_ways[target_way];

  // An evicting way with no holder counts as no entry for its own line
  assign requester  = host_mask_t'(1) << i_req.host;
  assign holders    = hit || i_req.kind == CK_EVICT1 ? entry.holders : '0;
  assign has_entry  = holders != '0;
  assign excl_entry = has_entry && entry.excl;

  // Free the target, keeping an evicting way's tag and reservation
  function automatic coh_way_t freed(input coh_way_t way);
    coh_way_t result;
    result = '0;
    if (way.evict) begin
      result         = way;
      result.holders = '0;
      result.excl    = 1'b0;
    end
    return result;
  endfunction

  // Apply the row of the request kind
  always_comb begin
    o_ways         = i_ways;
    row_res        = CR_GO;
    o_way          = target_way;
    o_victim_taken = 1'b0;
    o_set_free     = 1'b0;
    snoop_set      = '0;
    target         = entry;

    case (i_req.kind)
      CK_RD_REQ, CK_RD_OWN: begin
        if (!has_entry && !hit && !free_any) begin
          // No way for the line: reserve a victim, or wait for an eviction
          if (victim_any) begin
            row_res                  = CR_VICTIM;
            o_way                    = victim_way;
            o_victim_taken           = 1'b1;
            o_ways[victim_way].evict = 1'b1;
          end else begin
            row_res = CR_FULL;
          end
        end else begin
          if (!has_entry) begin
            // Install in the line's evicting way or the lowest free way
            o_way          = hit ? hit_way : free_way;
            target         = hit ? entry : '0;
            target.valid   = 1'b1;
            target.tag     = i_tag;
            target.holders = requester;
            target.excl    = i_req.kind == CK_RD_OWN;
          end else if (i_req.kind == CK_RD_REQ) begin
            if (excl_entry && holders != requester) begin
              snoop_set      = holders;
              target.holders = requester;
            end else begin
              target.holders = holders | requester;
            end
            target.excl = 1'b0;
          end else begin
            snoop_set      = holders & ~requester;
            target.holders = requester;
            target.excl    = 1'b1;
          end
          o_ways[o_way] = target;
        end
      end

      CK_WRITE: begin
        if (has_entry) begin
          snoop_set          = holders;
          o_ways[target_way] = freed(entry);
        end
      end

      CK_WB: begin
        if (excl_entry && holders == requester) begin
          o_ways[target_way] = freed(entry);
        end else begin
          row_res = CR_STALE;
        end
      end

      CK_EVICT1: begin
        if (has_entry) begin
          snoop_set          = holders;
          o_ways[target_way] = freed(entry);
        end
      end

      CK_EVICT2: begin
        o_set_free = 1'b1;
        if (i_req.wait_cancel) begin
          o_ways[target_way] = '0;
        end else begin
          target             = '0;
          target.valid       = 1'b1;
          target.tag         = i_wait_tag;
          target.holders     = host_mask_t'(1) << i_req.wait_host;
          target.excl        = i_req.wait_own;
          o_ways[target_way] = target;
        end
      end

      CK_SWEEP, CK_UNGRANT: begin
        if ((holders & requester) != '0) begin
          if (i_req.kind == CK_SWEEP) begin
            snoop_set = requester;
          end
          target.holders = holders & ~requester;
          o_ways[target_way] = target.holders == '0 ? freed(entry) : target;
        end
      end

      default: ;
    endcase

    // Lost coherence: answer ERROR, snoop nobody and change nothing
    if (i_lost) begin
      o_ways         = i_ways;
      row_res        = CR_ERROR;
      o_victim_taken = 1'b0;
      snoop_set      = '0;
    end
  end

  // Count a fail-stopped host as answered, with poison where it held the line E
  assign o_snoop_excl = excl_entry ? holders : '0;
  assign o_snoop      = snoop_set & ~i_fail_stop;
  assign o_poison     = snoop_set & i_fail_stop & o_snoop_excl;

  // Report snoops where the row goes on to memory
  assign o_res        = row_res == CR_GO && (o_snoop | o_poison) != '0 ? CR_SNOOP : row_res;

  // Rule table rows
`ifndef SYNTHESIS
  typedef enum int {
    ROW_RD_REQ_NO_ENTRY,
    ROW_RD_REQ_SHARERS,
    ROW_RD_REQ_OTHER_E,
    ROW_RD_OWN_NO_OTHER,
    ROW_RD_OWN_OTHERS,
    ROW_WRITE_NO_ENTRY,
    ROW_WRITE_HOLDERS,
    ROW_WB_OWNER,
    ROW_WB_STALE,
    ROW_EVICT_FIRST_HOLDERS,
    ROW_EVICT_FIRST_EMPTY,
    ROW_EVICT_SECOND_INSTALL,
    ROW_EVICT_SECOND_CANCELLED,
    ROW_SWEEP_HOLDER,
    ROW_SWEEP_NOT_HOLDER,
    ROW_UNGRANT,
    ROWS
  } rule_row_e;

  logic       [ROWS-1:0] rule_row;
  host_mask_t            row_requester;
  host_mask_t            row_holders;
  logic                  row_entry;
  logic                  row_excl;
  logic                  row_owner;
  host_mask_t            row_reserved;

  // Classify each applied lookup by its row, from the ways as read
  always_comb begin
    row_requester = host_mask_t'(1) << i_req.host;
    row_entry     = 1'b0;
    row_holders   = '0;
    row_excl      = 1'b0;
    row_owner     = 1'b0;
    for (int w = 0; w < FILTER_WAYS; w++) begin
      if (i_ways[w].valid && i_ways[w].tag == i_tag && !(i_ways[w].evict && i_ways[w].holders == '0)) begin
        row_entry   = 1'b1;
        row_holders = i_ways[w].holders;
        row_excl    = i_ways[w].excl;
        row_owner   = i_ways[w].excl && i_ways[w].holders == row_requester;
      end
    end
    row_reserved = i_ways[i_req.way].holders;

    rule_row = '0;
    if (i_apply && !i_lost) begin
      case (i_req.kind)
        CK_RD_REQ: begin
          rule_row[ROW_RD_REQ_NO_ENTRY] = !row_entry;
          rule_row[ROW_RD_REQ_SHARERS]  = row_entry && (!row_excl || row_owner);
          rule_row[ROW_RD_REQ_OTHER_E]  = row_entry && row_excl && !row_owner;
        end
        CK_RD_OWN: begin
          rule_row[ROW_RD_OWN_NO_OTHER] = (row_holders & ~row_requester) == '0;
          rule_row[ROW_RD_OWN_OTHERS]   = (row_holders & ~row_requester) != '0;
        end
        CK_WRITE: begin
          rule_row[ROW_WRITE_NO_ENTRY] = row_holders == '0;
          rule_row[ROW_WRITE_HOLDERS]  = row_holders != '0;
        end
        CK_WB: begin
          rule_row[ROW_WB_OWNER] = row_owner;
          rule_row[ROW_WB_STALE] = !row_owner;
        end
        CK_EVICT1: begin
          rule_row[ROW_EVICT_FIRST_HOLDERS] = row_reserved != '0;
          rule_row[ROW_EVICT_FIRST_EMPTY]   = row_reserved == '0;
        end
        CK_EVICT2: begin
          rule_row[ROW_EVICT_SECOND_INSTALL]   = !i_req.wait_cancel;
          rule_row[ROW_EVICT_SECOND_CANCELLED] = i_req.wait_cancel;
        end
        CK_SWEEP: begin
          rule_row[ROW_SWEEP_HOLDER]     = (row_holders & row_requester) != '0;
          rule_row[ROW_SWEEP_NOT_HOLDER] = (row_holders & row_requester) == '0;
        end
        default: rule_row[ROW_UNGRANT] = 1'b1;
      endcase
    end
  end

  // Cover points
  c_rd_req_no_entry : cover property (@(posedge i_clk) rule_row[ROW_RD_REQ_NO_ENTRY]);
  c_rd_req_sharers : cover property (@(posedge i_clk) rule_row[ROW_RD_REQ_SHARERS]);
  c_rd_req_other_e : cover property (@(posedge i_clk) rule_row[ROW_RD_REQ_OTHER_E]);
  c_rd_own_no_other : cover property (@(posedge i_clk) rule_row[ROW_RD_OWN_NO_OTHER]);
  c_rd_own_others : cover property (@(posedge i_clk) rule_row[ROW_RD_OWN_OTHERS]);
  c_write_no_entry : cover property (@(posedge i_clk) rule_row[ROW_WRITE_NO_ENTRY]);
  c_write_holders : cover property (@(posedge i_clk) rule_row[ROW_WRITE_HOLDERS]);
  c_wb_owner : cover property (@(posedge i_clk) rule_row[ROW_WB_OWNER]);
  c_wb_stale : cover property (@(posedge i_clk) rule_row[ROW_WB_STALE]);
  c_evict_first_holders : cover property (@(posedge i_clk) rule_row[ROW_EVICT_FIRST_HOLDERS]);
  c_evict_first_empty : cover property (@(posedge i_clk) rule_row[ROW_EVICT_FIRST_EMPTY]);
  c_evict_second_install : cover property (@(posedge i_clk) rule_row[ROW_EVICT_SECOND_INSTALL]);
  c_evict_second_cancelled : cover property (@(posedge i_clk) rule_row[ROW_EVICT_SECOND_CANCELLED]);
  c_sweep_holder : cover property (@(posedge i_clk) rule_row[ROW_SWEEP_HOLDER]);
  c_sweep_not_holder : cover property (@(posedge i_clk) rule_row[ROW_SWEEP_NOT_HOLDER]);
  c_ungrant : cover property (@(posedge i_clk) rule_row[ROW_UNGRANT]);

  // Results beside the rows: a victim way, a full set, lost coherence and a failed E holder
  c_victim : cover property (@(posedge i_clk) i_apply && o_res == CR_VICTIM);
  c_set_full : cover property (@(posedge i_clk) i_apply && o_res == CR_FULL);
  c_lost : cover property (@(posedge i_clk) i_apply && i_lost);
  c_poison : cover property (@(posedge i_clk) i_apply && o_poison != '0);
`endif

endmodule
