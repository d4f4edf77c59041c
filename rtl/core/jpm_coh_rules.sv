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

endmodule
