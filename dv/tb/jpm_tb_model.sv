// Reference model and scoreboard

package jpm_tb_model_pkg;

  import jpm_tb_pkg::*;
  import jpm_tb_ecc_pkg::*;

  localparam int NUM_HOSTS = 4;
  localparam int NUM_INDICES = 2048;
  localparam int NUM_TAGS = 256;
  localparam int SHARED_ENTRIES = 64;

  // Version and shared-extent registers
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam bit [11:0] REG_EXT_MEMBER0 = 12'h030;
  localparam bit [11:0] REG_SNOOP_TIMEOUT = 12'h04C;
  localparam bit [11:0] REG_SRAM_SEC_FILTER = 12'h0B4;
  localparam bit [11:0] REG_COH_STATUS = 12'h0C0;
  localparam bit [11:0] REG_COH_EVICTIONS = 12'h0C4;
  localparam bit [11:0] REG_COH_POISONS = 12'h0C8;
  localparam bit [31:0] EXT_CMD_SHARED = 32'h0000_0004;
  localparam int EXT_STATUS_SHARED_BIT = 6;
  localparam int EXT_STATE_MEMBERS_SHIFT = 24;
  localparam int EXT_STATE_LEAVING_SHIFT = 28;
  localparam int MEMBER_BIT = 0;
  localparam int MEMBER_LEAVING_BIT = 1;
  localparam int MEMBER_RW_BIT = 2;
  localparam int MEMBER_INDEX_SHIFT = 8;
  localparam int COH_LOST_BIT = 8;
  localparam int COH_CLEARING_BIT = 9;
  localparam int SNOOP_TIMEOUT_RESET = 16;
  localparam int ER_LEAVING = 18;
  localparam int ER_COH_POISON = 19;
  localparam int ER_FILTER_ECC = 20;

  function automatic bit [11:0] reg_ext_member(int host);
    return REG_EXT_MEMBER0 + 12'(host) * 12'h004;
  endfunction

  function automatic bit [11:0] reg_coh_host_status(int host);
    return 12'h300 + 12'(host) * 12'h010;
  endfunction

  function automatic bit [11:0] reg_coh_snoops(int host);
    return 12'h304 + 12'(host) * 12'h010;
  endfunction

  function automatic bit [11:0] reg_coh_snoop_data(int host);
    return 12'h308 + 12'(host) * 12'h010;
  endfunction

  function automatic bit [11:0] reg_coh_stale_wbs(int host);
    return 12'h30C + 12'(host) * 12'h010;
  endfunction

  typedef enum int {
    XS_DIRTY = 0,
    XS_ZEROING = 1,
    XS_CLEAN = 2,
    XS_OWNED = 3,
    XS_DRAINING = 4,
    XS_SHARED = 5
  } extent_state_e;

  typedef enum int {
    CMD_ZERO = 1,
    CMD_MAP = 2,
    CMD_UNMAP = 3
  } extent_command_e;

  typedef struct {
    extent_state_e state;
    int            host;
    int            index;
    bit            rw;
  } owner_t;

  // Members of a SHARED extent
  typedef struct {
    bit [NUM_HOSTS-1:0] members;
    bit [NUM_HOSTS-1:0] leaving;
    bit [NUM_HOSTS-1:0] rw;
    int                 index[NUM_HOSTS];
  } share_t;

  typedef struct {
    bit valid;
    bit rw;
    int device_extent;
    bit map_pending;
    int unmap_group;
    bit shared;
  } table_entry_t;

  // One request in flight and what its response must be
  typedef struct {
    tb_req_t    request;
    int         host;
    int         index;
    longint     device_line;
    bit [1:0]   status;
    line_data_t data;
    bit         may_error;
    bit         may_poison;
    bit         shared;
    int         record;
    int         group;
    int         order;
    longint     sent_cycle;
    longint     serial;
  } expect_t;

  // Requests that may see either side of an UNMAP
  typedef struct {
    int host;
    int index;
    int next_order;
    bit outcome_error[int];
  } cut_group_t;

  class jpm_tb_model;

    int           extent_log2;
    int           device_log2;
    int           lines_per_extent;
    int           num_extents;
    int           errors = 0;
    int           max_messages = 40;
    bit           lenient_reads = 0;
    bit           member_leave = 1;

    owner_t       owner[];
    share_t       share[];
    int           shared_entries = 0;
    bit           coh_lost = 0;
    bit           port_disabled[NUM_HOSTS];
    table_entry_t table_entry[NUM_HOSTS][NUM_INDICES];
    line_data_t   memory[longint];
    bit           poisoned[longint];

    expect_t      inflight[NUM_HOSTS][NUM_TAGS];
    bit           live[NUM_HOSTS][NUM_TAGS];
    int           free_tags[NUM_HOSTS][$];
    int           outstanding[NUM_HOSTS];
    cut_group_t   groups[$];

    // Statistics
    longint       sent[NUM_HOSTS];
    longint       received[NUM_HOSTS];
    longint       read_lines[NUM_HOSTS];
    longint       ok_responses;
    longint       error_responses;
    longint       poison_responses;
    longint       ambiguous_errors;
    longint       first_response_cycle[NUM_HOSTS];
    longint       last_response_cycle[NUM_HOSTS];
    longint       latency_sum;
    longint       latency_count;
    tb_rsp_t      last_response[NUM_HOSTS];
    expect_t      last_checked;
    longint       shared_sent[NUM_HOSTS];

    function new(int extent_log2, int device_log2);
      this.extent_log2 = extent_log2;
      this.device_log2 = device_log2;
      lines_per_extent = 1 << (extent_log2 - 6);
      num_extents = 1 << (device_log2 - extent_log2);
      owner = new[num_extents];
      share = new[num_extents];
      void'($value$plusargs("coh_leave=%d", member_leave));
      reset();
    endfunction

    function void report(string message);
      errors++;
      if (errors <= max_messages) $display("ERROR model: %s", message);
    endfunction

    // Reset clears maps, traffic and the device
    function void reset();
      foreach (owner[x]) begin
        owner[x] = '{XS_DIRTY, 0, 0, 0};
        share[x].members = '0;
        share[x].leaving = '0;
        share[x].rw = '0;
        for (int h = 0; h < NUM_HOSTS; h++) share[x].index[h] = 0;
      end
      shared_entries = 0;
      coh_lost = 0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        port_disabled[h] = 0;
        for (int i = 0; i < NUM_INDICES; i++) table_entry[h][i] = '{0, 0, 0, 0, -1, 0};
        abandon_host(h);
      end
      memory.delete();
      poisoned.delete();
      groups.delete();
    endfunction

    // Forget every request of a host, as after a port restart
    function void abandon_host(int host);
      free_tags[host].delete();
      for (int t = 0; t < NUM_TAGS; t++) begin
        live[host][t] = 0;
        free_tags[host].push_back(t);
      end
      outstanding[host] = 0;
    endfunction

    // Host signature in the top byte of every word
    static function bit [7:0] signature(int host);
      return 8'hC0 | 8'(host);
    endfunction

    function line_data_t sign_data(int host, line_data_t data);
      for (int w = 0; w < 8; w++) data[64*w+56+:8] = signature(host);
      return data;
    endfunction

    // Address helpers
    function bit [39:0] host_line(int index, int offset);
      return (40'(index) << (extent_log2 - 6)) | 40'(offset);
    endfunction

    function int index_of(bit [39:0] line);
      longint shifted = longint'(line >> (extent_log2 - 6));
      return (shifted >= NUM_INDICES) ? NUM_INDICES : int'(shifted);
    endfunction

    // Extent commands, mirrored
    function bit command_accepted(extent_command_e op, int host, int index, int device_extent);
      if (device_extent >= num_extents || index >= NUM_INDICES) return 0;
      case (op)
        CMD_ZERO: return owner[device_extent].state == XS_DIRTY;
        CMD_MAP: return owner[device_extent].state == XS_CLEAN && !table_entry[host][index].valid;
        CMD_UNMAP: begin
          if (owner[device_extent].state == XS_SHARED)
            return member_leave && share[device_extent].members[host] && !share[device_extent].leaving[host] &&
                share[device_extent].index[host] == index;
          return owner[device_extent].state == XS_OWNED && owner[device_extent].host == host &&
              owner[device_extent].index == index;
        end
        default: return 0;
      endcase
    endfunction

    // MAP with SHARED
    function bit shared_map_accepted(int host, int index, int device_extent);
      if (device_extent >= num_extents || index >= NUM_INDICES) return 0;
      if (table_entry[host][index].valid || coh_lost || port_disabled[host]) return 0;
      if (owner[device_extent].state == XS_CLEAN) return shared_entries < SHARED_ENTRIES;
      return owner[device_extent].state == XS_SHARED && !share[device_extent].members[host];
    endfunction

    function void end_shared_map(int host, int index, int device_extent, bit rw, bit accepted);
      table_entry[host][index].map_pending = 0;
      if (!accepted) return;
      if (owner[device_extent].state != XS_SHARED) shared_entries++;
      table_entry[host][index] = '{1, rw, device_extent, 0, -1, 1};
      owner[device_extent] = '{XS_SHARED, 0, 0, 0};
      share[device_extent].members[host] = 1;
      share[device_extent].leaving[host] = 0;
      share[device_extent].rw[host] = rw;
      share[device_extent].index[host] = index;
    endfunction

    // EXT_STATE and EXT_MEMBERh of an extent, as the register map gives them
    function bit [31:0] ext_state_value(int device_extent);
      owner_t entry = owner[device_extent];
      if (entry.state == XS_SHARED) begin
        return 32'(XS_SHARED) | (32'(share[device_extent].members) << EXT_STATE_MEMBERS_SHIFT) |
            (32'(share[device_extent].leaving) << EXT_STATE_LEAVING_SHIFT);
      end
      if (entry.state != XS_OWNED && entry.state != XS_DRAINING) return 32'(entry.state);
      return 32'(entry.state) | (32'(entry.host) << 4) | (32'(entry.index) << 8) | (32'(entry.rw) << 20);
    endfunction

    function bit [31:0] ext_member_value(int device_extent, int host);
      if (owner[device_extent].state != XS_SHARED || !share[device_extent].members[host]) return '0;
      return (32'(1) << MEMBER_BIT) | (32'(share[device_extent].leaving[host]) << MEMBER_LEAVING_BIT) |
          (32'(share[device_extent].rw[host]) << MEMBER_RW_BIT) |
          (32'(share[device_extent].index[host]) << MEMBER_INDEX_SHIFT);
    endfunction

    // Device extent and line of a host line of a shared extent, or -1
    function longint shared_line(int host, bit [39:0] line);
      int index = index_of(line);
      if (index >= NUM_INDICES || !table_entry[host][index].valid || !table_entry[host][index].shared) return -1;
      return (longint'(table_entry[host][index].device_extent) << (extent_log2 - 6)) |
          (longint'(line) & (lines_per_extent - 1));
    endfunction

    function bit is_shared_line(longint device_line);
      longint device_extent = device_line >> (extent_log2 - 6);
      return device_extent < num_extents && owner[device_extent].state == XS_SHARED;
    endfunction

    // Record code that translation gives a request, 0 when it passes
    function int record_code(int host, tb_req_op_e op, bit [39:0] line);
      int index = index_of(line);
      bit writes = op != TB_RD && op != TB_RD_OWN;
      table_entry_t entry;
      if (index >= NUM_INDICES) return 1;
      entry = table_entry[host][index];
      if (!entry.valid) return 2;
      if (!entry.shared) return (writes && !entry.rw) ? 3 : 0;
      if (share[entry.device_extent].leaving[host]) begin
        if (op != TB_WB) return ER_LEAVING;
        return entry.rw ? 0 : 3;
      end
      if (op != TB_RD && !entry.rw) return 3;
      return 0;
    endfunction

    function void zero_started(int device_extent);
      owner[device_extent].state = XS_ZEROING;
    endfunction

    // A CLEAN extent holds zeros
    function void extent_clean(int device_extent);
      longint base = longint'(device_extent) << (extent_log2 - 6);
      owner[device_extent].state = XS_CLEAN;
      for (int offset = 0; offset < lines_per_extent; offset++) begin
        memory.delete(base + offset);
        poisoned.delete(base + offset);
      end
    endfunction

    function void begin_map(int host, int index);
      table_entry[host][index].map_pending = 1;
    endfunction

    function void end_map(int host, int index, int device_extent, bit rw, bit accepted);
      table_entry[host][index].map_pending = 0;
      if (!accepted) return;
      table_entry[host][index].valid = 1;
      table_entry[host][index].rw = rw;
      table_entry[host][index].device_extent = device_extent;
      owner[device_extent] = '{XS_OWNED, host, index, rw};
    endfunction

    // Requests in flight or sent during the UNMAP may land on either side of it
    function void begin_unmap(int host, int index);
      cut_group_t group;
      int id = groups.size();
      group.host = host;
      group.index = index;
      group.next_order = 0;
      groups.push_back(group);
      table_entry[host][index].unmap_group = id;
      // Number the live requests in the order they were sent
      begin
        expect_t ordered[$];
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (live[host][t] && inflight[host][t].index == index && inflight[host][t].group < 0 &&
              inflight[host][t].status != TB_ST_ERROR) begin
            ordered.push_back(inflight[host][t]);
          end
        end
        ordered.sort(e) with (e.serial);
        foreach (ordered[k]) begin
          int tag = ordered[k].request.tag;
          inflight[host][tag].may_error = 1;
          inflight[host][tag].group = id;
          inflight[host][tag].order = groups[id].next_order++;
        end
      end
    endfunction

    // A member stays valid and LEAVING until its leave ends
    function void end_unmap(int host, int index, bit accepted);
      int device_extent = table_entry[host][index].device_extent;
      table_entry[host][index].unmap_group = -1;
      if (!accepted) return;
      if (table_entry[host][index].shared) begin
        share[device_extent].leaving[host] = 1;
        return;
      end
      table_entry[host][index].valid = 0;
      owner[device_extent].state = XS_DRAINING;
    endfunction

    // The leave ended: the host is out of the member mask, and the last member's extent is zero-filled
    function void end_leave(int host, int index);
      int device_extent = table_entry[host][index].device_extent;
      if (!table_entry[host][index].shared || !share[device_extent].leaving[host]) begin
        report($sformatf("host %0d index %0d: leave ended, but the model has no leave of it", host, index));
        return;
      end
      table_entry[host][index] = '{0, 0, 0, 0, -1, 0};
      share[device_extent].members[host] = 0;
      share[device_extent].leaving[host] = 0;
      share[device_extent].rw[host] = 0;
      share[device_extent].index[host] = 0;
      if (share[device_extent].members == 0) begin
        owner[device_extent].state = XS_ZEROING;
        shared_entries--;
      end
    endfunction

    function bit leave_in_progress(int host);
      foreach (share[x]) if (share[x].leaving[host]) return 1;
      return 0;
    endfunction

    // Tags
    function int take_tag(int host);
      if (free_tags[host].size() == 0) return -1;
      return free_tags[host].pop_front();
    endfunction

    // Take one chosen tag, so a test can reuse a tag as soon as its response is in
    function bit take_chosen_tag(int host, int tag);
      for (int k = 0; k < free_tags[host].size(); k++) begin
        if (free_tags[host][k] == tag) begin
          free_tags[host].delete(k);
          return 1;
        end
      end
      return 0;
    endfunction

    function int tags_free(int host);
      return free_tags[host].size();
    endfunction

    // What a read of a device line returns, by the line-code rule
    function bit [1:0] read_view(longint device_line, output line_data_t data);
      line_data_t stored = memory.exists(device_line) ? memory[device_line] : '0;
      data = stored;
      if (poisoned.exists(device_line) && poisoned[device_line]) return TB_ST_POISON;
      if (line_faults.exists(device_line)) begin
        line_fault_t fault = line_faults[device_line];
        line_data_t faulty_data = stored;
        line_user_t faulty_user = encode_line(stored);
        line_data_t corrected;
        int device;
        if (fault.axi_error) return TB_ST_ERROR;
        apply_line_fault(faulty_data, faulty_user, fault);
        if (decode_line(faulty_data, faulty_user, corrected, device) == DEC_UNCORRECTABLE) return TB_ST_POISON;
        data = corrected;
      end
      return TB_ST_OK;
    endfunction

    // Predict a request at the moment it is handed to the host
    function void expect_request(int host, tb_req_t request, longint cycle);
      expect_t entry;
      int index = index_of(request.addr);
      bit error = 0;
      entry.request = request;
      entry.host = host;
      entry.index = index;
      entry.data = '0;
      entry.may_error = 0;
      entry.may_poison = 0;
      entry.group = -1;
      entry.order = 0;
      entry.sent_cycle = cycle;
      entry.serial = sent[host];
      entry.device_line = -1;

      entry.shared = 0;
      entry.record = record_code(host, request.op, request.addr);
      error = entry.record != 0;
      if (index < NUM_INDICES && table_entry[host][index].valid && table_entry[host][index].shared) entry.shared = 1;

      if (!error) begin
        longint offset = longint'(request.addr) & (lines_per_extent - 1);
        entry.device_line = (longint'(table_entry[host][index].device_extent) << (extent_log2 - 6)) | offset;
      end
      if (index < NUM_INDICES && table_entry[host][index].map_pending) begin
        report($sformatf("host %0d request to index %0d while it is being mapped", host, index));
      end

      if (error) begin
        entry.status = TB_ST_ERROR;
      end else if (entry.shared) begin
        // The coherence checker judges the data of a shared line
        entry.status = TB_ST_OK;
        shared_sent[host]++;
      end else begin
        line_data_t view;
        bit [1:0] view_status = read_view(entry.device_line, view);
        case (request.op)
          TB_RD, TB_RD_OWN: begin
            entry.status = view_status;
            entry.data = view;
            if (lenient_reads) entry.may_poison = 1;
          end
          TB_WR_FULL, TB_WB: begin
            entry.status = TB_ST_OK;
            memory[entry.device_line] = request.data;
            poisoned[entry.device_line] = 0;
          end
          default: begin
            if (view_status == TB_ST_OK) begin
              for (int b = 0; b < 64; b++) begin
                if (request.mask[b]) view[8*b+:8] = request.data[8*b+:8];
              end
              entry.status = TB_ST_OK;
              memory[entry.device_line] = view;
              poisoned[entry.device_line] = 0;
            end else begin
              entry.status = TB_ST_ERROR;
              poisoned[entry.device_line] = 1;
            end
          end
        endcase
      end

      // Either side of an UNMAP in progress
      if (index < NUM_INDICES && table_entry[host][index].unmap_group >= 0 && entry.status != TB_ST_ERROR) begin
        int id = table_entry[host][index].unmap_group;
        entry.may_error = 1;
        entry.group = id;
        entry.order = groups[id].next_order++;
      end

      if (live[host][request.tag]) report($sformatf("host %0d tag %0d reused while live", host, request.tag));
      inflight[host][request.tag] = entry;
      live[host][request.tag] = 1;
      outstanding[host]++;
      sent[host]++;
    endfunction

    // Name the host whose signature shows in a line, or -1
    function int foreign_signature(int host, line_data_t data);
      for (int w = 0; w < 8; w++) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (h != host && data[64*w+56+:8] == signature(h)) return h;
        end
      end
      return -1;
    endfunction

    // Check one response
    function void check_response(int host, tb_rsp_t response, longint cycle);
      expect_t entry;
      bit is_read;
      string what;
      if (!live[host][response.tag]) begin
        report($sformatf("host %0d: response for tag %0d, which is not in flight", host, response.tag));
        return;
      end
      entry = inflight[host][response.tag];
      last_checked = entry;
      last_response[host] = response;
      live[host][response.tag] = 0;
      free_tags[host].push_back(response.tag);
      outstanding[host]--;
      received[host]++;
      if (first_response_cycle[host] == 0) first_response_cycle[host] = cycle;
      last_response_cycle[host] = cycle;
      is_read = entry.request.op == TB_RD || entry.request.op == TB_RD_OWN;
      what = $sformatf("host %0d tag %0d %s line %h", host, response.tag, entry.request.op.name(),
                       entry.request.addr);

      if (is_read != (response.op == TB_RD_DATA)) begin
        report($sformatf("%s: answered with %s", what, response.op.name()));
        return;
      end

      case (response.status)
        TB_ST_OK: ok_responses++;
        TB_ST_ERROR: error_responses++;
        TB_ST_POISON: poison_responses++;
        default: ;
      endcase

      if (entry.group >= 0) groups[entry.group].outcome_error[entry.order] = response.status == TB_ST_ERROR;

      if (response.status != entry.status) begin
        bit allowed = 0;
        if (entry.may_error && response.status == TB_ST_ERROR) allowed = 1;
        if (entry.may_poison && is_read && response.status != TB_ST_OK) allowed = 1;
        if (!allowed) begin
          report($sformatf("%s: status %0d, expected %0d", what, response.status, entry.status));
          return;
        end
        if (entry.may_error) ambiguous_errors++;
      end

      if (!is_read) return;
      if (response.status == TB_ST_ERROR && response.data != '0) report($sformatf("%s: ERROR data not zero", what));
      if (response.status != TB_ST_OK) return;
      read_lines[host]++;
      if (response.t_rsp_pin > response.t_req_pin) begin
        latency_sum += response.t_rsp_pin - response.t_req_pin;
        latency_count++;
      end
      if (!entry.shared && response.data != entry.data) begin
        int other = foreign_signature(host, response.data);
        if (other >= 0) report($sformatf("%s: LEAK, data carries host %0d's signature", what, other));
        else report($sformatf("%s: data mismatch\n  seen     %h\n  expected %h", what, response.data, entry.data));
      end
    endfunction

    function bit live_to_index(int host, int index);
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (live[host][t] && inflight[host][t].index == index) return 1;
      end
      return 0;
    endfunction

    function int total_outstanding();
      int total = 0;
      for (int h = 0; h < NUM_HOSTS; h++) total += outstanding[h];
      return total;
    endfunction

    // Report every request still waiting
    function void report_lost(int limit);
      int shown = 0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (live[h][t]) begin
            if (shown < limit) begin
              report($sformatf("host %0d tag %0d %s line %h sent at cycle %0d never answered", h, t,
                               inflight[h][t].request.op.name(), inflight[h][t].request.addr,
                               inflight[h][t].sent_cycle));
            end
            shown++;
          end
        end
      end
      if (shown > limit) report($sformatf("%0d requests in all never answered", shown));
    endfunction

    // Requests across an UNMAP must see the old mapping, then the new one
    function void check_cuts();
      foreach (groups[g]) begin
        bit seen_error = 0;
        int first_error = -1;
        for (int order = 0; order < groups[g].next_order; order++) begin
          if (!groups[g].outcome_error.exists(order)) continue;
          if (groups[g].outcome_error[order]) begin
            if (!seen_error) first_error = order;
            seen_error = 1;
          end else if (seen_error) begin
            report($sformatf("host %0d index %0d: request %0d completed after request %0d of the same UNMAP got ERROR",
                             groups[g].host, groups[g].index, order, first_error));
            break;
          end
        end
      end
    endfunction

  endclass

endpackage
