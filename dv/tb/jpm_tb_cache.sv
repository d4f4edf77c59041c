// Host cache model of shared extents

package jpm_tb_cache_pkg;

  import jpm_tb_pkg::*;

  // Status of an operation given up with its session
  localparam bit [1:0] TB_ST_LOST = 2'd3;

  // Class C and snoops
  localparam int TB_SNOOP_LIMIT = 32;
  localparam int TB_SNOOP_LIMIT_MAX = 128;
  localparam int TB_ANSWER_BOUND = 1024;
  localparam int TB_RESULTS_KEPT = 4096;

  typedef enum int {
    TB_LS_I,
    TB_LS_S,
    TB_LS_E
  } tb_line_state_e;

  typedef enum int {
    CE_READ_SENT,
    CE_GRANT,
    CE_SNOOP,
    CE_ANSWER,
    CE_WB_SENT,
    CE_WB_CPL,
    CE_WRITE_SENT,
    CE_WRITE_CPL,
    CE_DROP,
    CE_STORE,
    CE_LOST,
    CE_RAW_SENT,
    CE_RAW_RSP
  } tb_coh_event_e;

  typedef struct {
    tb_coh_event_e  kind;
    int             host;
    bit [39:0]      addr;
    bit [3:0]       opcode;
    bit [7:0]       tag;
    bit [1:0]       status;
    bit [511:0]     data;
    bit [63:0]      mask;
    tb_line_state_e state;
    bit             dirty;
    longint         cycle;
    longint         pin;
    longint         serial;
  } tb_coh_event_t;

  // Snoop answer waiting to be packed
  typedef struct {
    tb_msg_t message;
    bit [39:0] addr;
    longint  taken;
    longint  ready;
    bit      bad;
  } tb_answer_t;

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_WRITE,
    OP_EVICT
  } tb_cache_op_e;

  typedef struct {
    tb_cache_op_e kind;
    bit [39:0]    addr;
    bit [511:0]   data;
    bit [63:0]    mask;
  } tb_cache_op_t;

  typedef struct {
    bit         done;
    bit [1:0]   status;
    bit [511:0] data;
  } tb_cache_result_t;

  // One line of a shared extent as this host holds it
  typedef struct {
    tb_line_state_e state;
    bit             dirty;
    bit [511:0]     data;
    bit             reading;
    int             ops[$];
  } tb_line_t;

  // What a cache tag is waiting for
  typedef struct {
    bit [3:0]   opcode;
    bit [39:0]  addr;
    bit [511:0] data;
    int         op;
    bit         raw;
    longint     order;
  } tb_tag_use_t;

  // Credit class of a message: 0 A, 1 B, 2 C
  function automatic int tb_coh_class(input bit [3:0] opcode);
    if (opcode == TB_OP_BI_RSP || opcode == TB_OP_BI_RSP_DATA || opcode == TB_OP_BI_SNP) return 2;
    if (opcode == TB_OP_WR_FULL || opcode == TB_OP_WR_PART || opcode == TB_OP_WB || opcode == TB_OP_RD_DATA)
      return 1;
    return 0;
  endfunction

  class jpm_tb_cache;

    int host;
    longint now;

    // Knobs
    int own_load_pct = 0;
    int evict_per_mille = 0;
    int answer_delay_min = 0;
    int answer_delay_max = 0;
    int extent_log2 = 12;
    bit record_events = 1'b1;
    bit keep_log = 1'b0;
    bit member[int];

    // A host that takes each BI_SNP and never answers it. The agent still
    // returns its class-C credit, so the block sees a live but silent member.
    bit swallow_snoops = 1'b0;
    longint swallowed = 0;

    // Misbehaving answers, each counting down once per answer it changes.
    // A bad id answer carries the snoop id plus 32, which is never outstanding,
    // and data for an S line is the line inverted, so that a write of it shows.
    int bad_id_answers = 0;
    int shared_data_answers = 0;

    // Lines, operations and tags
    tb_line_t lines[bit [39:0]];
    bit [39:0] line_list[$];
    tb_cache_op_t ops[int];
    tb_cache_result_t results[int];
    int next_op = 0;
    longint issued = 0;
    int tag_pool[$];
    bit tag_mine[256];
    bit tag_busy[256];
    tb_tag_use_t tag_use[256];
    bit tag_wait[bit [39:0]];

    // Messages for the agent: requests in classes A and B, answers in class C
    tb_msg_t out_q[$];
    tb_answer_t ans_q[$];
    bit snoop_open[TB_SNOOP_IDS];

    // Events and errors for the checker and the agent
    tb_coh_event_t events[$];
    tb_coh_event_t log[$];
    event changed;
    longint serial = 0;
    string problems[$];

    // Counts
    longint grants;
    longint snoops;
    longint snoop_data;
    longint wbs;
    longint wb_cpls;
    longint writes;
    longint drops;
    longint stores;
    longint loads;
    longint hits;

    function new(int host);
      this.host = host;
      set_tags(128, 247);
    endfunction

    function void problem(string message);
      problems.push_back(message);
    endfunction

    // Tags the cache may use
    function void set_tags(int first, int last);
      tag_pool.delete();
      for (int t = 0; t < 256; t++) tag_mine[t] = 1'b0;
      for (int t = first; t <= last; t++) begin
        tag_mine[t] = 1'b1;
        if (!tag_busy[t]) tag_pool.push_back(t);
      end
    endfunction

    function void set_evictions(int per_mille);
      evict_per_mille = per_mille;
    endfunction

    // Answers must still leave within the bound of the specification
    function void set_answer_delay(int min, int max);
      if (max > TB_ANSWER_BOUND / 2) max = TB_ANSWER_BOUND / 2;
      if (min > max) min = max;
      answer_delay_min = min;
      answer_delay_max = max;
    endfunction

    function void set_extent_log2(int n);
      extent_log2 = n;
    endfunction

    function void add_member(int index);
      member[index] = 1'b1;
    endfunction

    function void remove_member(int index);
      if (member.exists(index)) member.delete(index);
    endfunction

    // Event record of this host
    function void note(tb_coh_event_e kind, bit [39:0] addr, bit [3:0] opcode, bit [7:0] tag, bit [1:0] status,
                       bit [511:0] data, bit [63:0] mask, tb_line_state_e state, bit dirty, longint pin);
      tb_coh_event_t record;
      ->changed;
      if (!record_events) return;
      record.kind = kind;
      record.host = host;
      record.addr = addr;
      record.opcode = opcode;
      record.tag = tag;
      record.status = status;
      record.data = data;
      record.mask = mask;
      record.state = state;
      record.dirty = dirty;
      record.cycle = now;
      record.pin = pin;
      record.serial = serial++;
      events.push_back(record);
      if (keep_log) log.push_back(record);
    endfunction

    function void touch(bit [39:0] addr);
      tb_line_t line;
      if (lines.exists(addr)) return;
      line.state = TB_LS_I;
      line.dirty = 1'b0;
      line.data = '0;
      line.reading = 1'b0;
      lines[addr] = line;
      line_list.push_back(addr);
    endfunction

    // Queries
    function tb_line_state_e state_of(bit [39:0] addr);
      return lines.exists(addr) ? lines[addr].state : TB_LS_I;
    endfunction

    function bit dirty_of(bit [39:0] addr);
      return lines.exists(addr) && lines[addr].dirty;
    endfunction

    function bit [511:0] data_of(bit [39:0] addr);
      return lines.exists(addr) ? lines[addr].data : '0;
    endfunction

    function bit held(bit [39:0] addr);
      return lines.exists(addr) && (lines[addr].state != TB_LS_I || lines[addr].reading);
    endfunction

    function int outstanding();
      int count = 0;
      for (int t = 0; t < 256; t++) count += tag_busy[t];
      return count;
    endfunction

    function bit idle();
      return ops.size() == 0 && outstanding() == 0 && out_q.size() == 0 && ans_q.size() == 0;
    endfunction

    function bit op_done(int id);
      return results.exists(id) && results[id].done;
    endfunction

    function bit [1:0] op_status(int id);
      return results.exists(id) ? results[id].status : TB_ST_LOST;
    endfunction

    function bit [511:0] op_data(int id);
      return results.exists(id) ? results[id].data : '0;
    endfunction

    function void forget(int id);
      if (results.exists(id) && results[id].done) results.delete(id);
    endfunction

    // Operations, run in call order on each line
    function int post(tb_cache_op_e kind, bit [39:0] addr, bit [511:0] data, bit [63:0] mask);
      int id = next_op++;
      touch(addr);
      ops[id] = '{kind: kind, addr: addr, data: data, mask: mask};
      results[id] = '{done: 1'b0, status: TB_ST_OK, data: '0};
      lines[addr].ops.push_back(id);
      advance(addr);
      return id;
    endfunction

    function int post_load(bit [39:0] addr);
      return post(OP_LOAD, addr, '0, '0);
    endfunction

    function int post_store(bit [39:0] addr, bit [511:0] data, bit [63:0] mask = '1);
      return post(OP_STORE, addr, data, mask);
    endfunction

    function int post_write(bit [39:0] addr, bit [511:0] data, bit [63:0] mask = '1);
      return post(OP_WRITE, addr, data, mask);
    endfunction

    function int post_evict(bit [39:0] addr);
      return post(OP_EVICT, addr, '0, '0);
    endfunction

    // A request on a cache tag outside the cache rules, which leaves the
    // line alone. Its response is only recorded, as CE_RAW_RSP.
    function int post_raw(bit [3:0] opcode, bit [39:0] addr, bit [511:0] data = '0, bit [63:0] mask = '1);
      int id;
      if (!(opcode inside {TB_OP_RD_REQ, TB_OP_RD_OWN, TB_OP_WR_FULL, TB_OP_WR_PART, TB_OP_WB})) begin
        problem($sformatf("raw request with opcode %0d", opcode));
        return -1;
      end
      if (tag_pool.size() == 0) begin
        problem("raw request with every cache tag in use");
        return -1;
      end
      id = next_op++;
      results[id] = '{done: 1'b0, status: TB_ST_OK, data: '0};
      void'(issue(opcode, addr, data, mask, id, 1'b1));
      return id;
    endfunction

    // An answer outside the host obligations, with any snoop id, data and
    // address field, queued behind the answers already waiting
    function void post_answer(bit [3:0] opcode, bit [7:0] id, bit [511:0] data = '0, bit [39:0] addr = '0);
      tb_answer_t answer;
      answer.message = '{opcode: opcode, tag: id, status: TB_ST_OK, addr: addr, mask: '1, data: data};
      answer.addr = '0;
      answer.bad = 1'b0;
      answer.taken = now;
      answer.ready = now;
      ans_q.push_back(answer);
      ->changed;
    endfunction

    // Blocking forms
    task automatic wait_op(int id);
      while (!op_done(id)) @(changed);
    endtask

    task automatic load(bit [39:0] addr, output bit [511:0] data, output bit [1:0] status);
      int id = post_load(addr);
      wait_op(id);
      data = op_data(id);
      status = op_status(id);
      forget(id);
    endtask

    task automatic store(bit [39:0] addr, bit [511:0] data, bit [63:0] mask, output bit [1:0] status);
      int id = post_store(addr, data, mask);
      wait_op(id);
      status = op_status(id);
      forget(id);
    endtask

    task automatic write(bit [39:0] addr, bit [511:0] data, bit [63:0] mask, output bit [1:0] status);
      int id = post_write(addr, data, mask);
      wait_op(id);
      status = op_status(id);
      forget(id);
    endtask

    task automatic evict(bit [39:0] addr);
      int id = post_evict(addr);
      wait_op(id);
      forget(id);
    endtask

    task automatic wait_idle();
      while (!idle()) @(changed);
    endtask

    // Let every operation end, then evict every line that is held and wait
    // for every write-back
    task automatic flush();
      bit dirty;
      do begin
        int ids[$];
        wait_idle();
        foreach (line_list[i]) if (lines[line_list[i]].state != TB_LS_I) ids.push_back(post_evict(line_list[i]));
        foreach (ids[i]) begin
          wait_op(ids[i]);
          forget(ids[i]);
        end
        wait_idle();
        dirty = 1'b0;
        foreach (line_list[i]) dirty |= lines[line_list[i]].dirty;
      end while (dirty);
    endtask

    function void finish(int id, bit [1:0] status, bit [511:0] data);
      if (!results.exists(id)) return;
      results[id].done = 1'b1;
      results[id].status = status;
      results[id].data = data;
      if (results.exists(id - TB_RESULTS_KEPT)) results.delete(id - TB_RESULTS_KEPT);
      ops.delete(id);
      ->changed;
    endfunction

    // Queue a request on a free tag of the cache
    function bit [7:0] issue(bit [3:0] opcode, bit [39:0] addr, bit [511:0] data, bit [63:0] mask, int op,
                             bit raw = 1'b0);
      tb_msg_t message;
      int tag = tag_pool.pop_front();
      tag_busy[tag] = 1'b1;
      tag_use[tag] = '{opcode: opcode, addr: addr, data: data, op: op, raw: raw, order: issued++};
      message = '{opcode: opcode, tag: 8'(tag), status: TB_ST_OK, addr: addr, mask: mask, data: data};
      out_q.push_back(message);
      return 8'(tag);
    endfunction

    function void release_tag(int tag);
      tag_busy[tag] = 1'b0;
      if (tag_mine[tag]) tag_pool.push_back(tag);
    endfunction

    // Send the write-back of a dirty line, which then holds the line I
    function void write_back(bit [39:0] addr, int op);
      void'(issue(TB_OP_WB, addr, lines[addr].data, '1, op));
      lines[addr].state = TB_LS_I;
      lines[addr].dirty = 1'b0;
    endfunction

    function void drop(bit [39:0] addr);
      note(CE_DROP, addr, TB_OP_EMPTY, 0, TB_ST_OK, lines[addr].data, '0, lines[addr].state, 1'b0, now);
      lines[addr].state = TB_LS_I;
      drops++;
    endfunction

    function void apply_store(bit [39:0] addr, bit [511:0] data, bit [63:0] mask);
      for (int i = 0; i < 64; i++) if (mask[i]) lines[addr].data[8*i+:8] = data[8*i+:8];
      lines[addr].dirty = 1'b1;
      stores++;
      note(CE_STORE, addr, TB_OP_EMPTY, 0, TB_ST_OK, lines[addr].data, mask, TB_LS_E, 1'b1, now);
    endfunction

    // Run the operations of a line as far as they can go
    function void advance(bit [39:0] addr);
      while (lines[addr].ops.size() > 0) begin
        int id = lines[addr].ops[0];
        tb_cache_op_t op = ops[id];
        tb_line_state_e state = lines[addr].state;
        bit dirty = state == TB_LS_E && lines[addr].dirty;
        int tags_needed;
        if (lines[addr].reading) return;
        case (op.kind)
          OP_LOAD: tags_needed = state == TB_LS_I;
          OP_STORE: tags_needed = state != TB_LS_E;
          OP_WRITE: tags_needed = dirty ? 2 : 1;
          default: tags_needed = dirty;
        endcase
        if (tag_pool.size() < tags_needed) begin
          tag_wait[addr] = 1'b1;
          return;
        end
        case (op.kind)
          OP_LOAD: begin
            if (state != TB_LS_I) begin
              hits++;
              loads++;
              void'(lines[addr].ops.pop_front());
              finish(id, TB_ST_OK, lines[addr].data);
              continue;
            end
            lines[addr].reading = 1'b1;
            void'(issue($urandom_range(99) < own_load_pct ? TB_OP_RD_OWN : TB_OP_RD_REQ, addr, '0, '1, id));
            return;
          end
          OP_STORE: begin
            if (state == TB_LS_E) begin
              apply_store(addr, op.data, op.mask);
              void'(lines[addr].ops.pop_front());
              finish(id, TB_ST_OK, lines[addr].data);
              continue;
            end
            lines[addr].reading = 1'b1;
            void'(issue(TB_OP_RD_OWN, addr, '0, '1, id));
            return;
          end
          OP_WRITE: begin
            if (dirty) write_back(addr, -1);
            else if (state != TB_LS_I) drop(addr);
            void'(lines[addr].ops.pop_front());
            void'(issue(op.mask == '1 ? TB_OP_WR_FULL : TB_OP_WR_PART, addr, op.data, op.mask, id));
          end
          default: begin
            void'(lines[addr].ops.pop_front());
            if (dirty) begin
              write_back(addr, id);
            end else begin
              if (state != TB_LS_I) drop(addr);
              finish(id, TB_ST_OK, '0);
            end
          end
        endcase
      end
    endfunction

    // Once a cycle: random evictions, and operations that waited for a tag
    function void tick(longint cycle);
      now = cycle;
      if (evict_per_mille > 0 && line_list.size() > 0 && $urandom_range(999) < evict_per_mille) begin
        for (int attempt = 0; attempt < 8; attempt++) begin
          bit [39:0] addr = line_list[$urandom_range(line_list.size() - 1)];
          if (lines[addr].state != TB_LS_I && !lines[addr].reading && lines[addr].ops.size() == 0) begin
            int id = post_evict(addr);
            forget(id);
            break;
          end
        end
      end
      if (tag_pool.size() > 0 && tag_wait.size() > 0) begin
        bit [39:0] waiting[$];
        foreach (tag_wait[addr]) waiting.push_back(addr);
        tag_wait.delete();
        foreach (waiting[i]) advance(waiting[i]);
      end
    endfunction

    // The agent packed one of the cache's requests
    function void sent(tb_msg_t message, longint pin);
      if (tag_use[message.tag].raw) begin
        note(CE_RAW_SENT, message.addr, message.opcode, message.tag, TB_ST_OK, message.data, message.mask, TB_LS_I,
             1'b0, pin);
        return;
      end
      case (message.opcode)
        TB_OP_WB: begin
          wbs++;
          note(CE_WB_SENT, message.addr, message.opcode, message.tag, TB_ST_OK, message.data, '1, TB_LS_I, 1'b0, pin);
        end
        TB_OP_WR_FULL, TB_OP_WR_PART: begin
          writes++;
          note(CE_WRITE_SENT, message.addr, message.opcode, message.tag, TB_ST_OK, message.data, message.mask,
               TB_LS_I, 1'b0, pin);
        end
        default: note(CE_READ_SENT, message.addr, message.opcode, message.tag, TB_ST_OK, '0, '0, TB_LS_I, 1'b0, pin);
      endcase
    endfunction

    function bit owns(bit [7:0] tag);
      return tag_busy[tag];
    endfunction

    // RD_DATA of a read: install only with OK, then finish the operation that asked
    function void take_read_data(bit [7:0] tag, bit [1:0] status, bit [511:0] data, longint pin);
      tb_tag_use_t usage = tag_use[tag];
      bit [39:0] addr = usage.addr;
      if (usage.opcode != TB_OP_RD_REQ && usage.opcode != TB_OP_RD_OWN) begin
        problem($sformatf("RD_DATA for cache tag %0d, a %s", tag, tb_msg_name(usage.opcode)));
        return;
      end
      if (usage.raw) begin
        take_raw(tag, TB_OP_RD_DATA, status, data, pin);
        return;
      end
      release_tag(tag);
      grants++;
      lines[addr].reading = 1'b0;
      lines[addr].dirty = 1'b0;
      if (status == TB_ST_OK) begin
        lines[addr].state = usage.opcode == TB_OP_RD_OWN ? TB_LS_E : TB_LS_S;
        lines[addr].data = data;
      end else begin
        lines[addr].state = TB_LS_I;
      end
      note(CE_GRANT, addr, usage.opcode, tag, status, data, '0, lines[addr].state, 1'b0, pin);
      if (usage.op >= 0 && ops.exists(usage.op) && lines[addr].ops.size() > 0 && lines[addr].ops[0] == usage.op) begin
        int id = usage.op;
        void'(lines[addr].ops.pop_front());
        if (ops[id].kind == OP_LOAD) begin
          loads++;
          finish(id, status, status == TB_ST_OK ? data : '0);
        end else if (status == TB_ST_OK) begin
          apply_store(addr, ops[id].data, ops[id].mask);
          finish(id, status, lines[addr].data);
        end else begin
          finish(id, status, '0);
        end
      end
      advance(addr);
    endfunction

    // CPL of a write-back or an uncached write
    function void take_cpl(bit [7:0] tag, bit [1:0] status, longint pin);
      tb_tag_use_t usage = tag_use[tag];
      bit [39:0] addr = usage.addr;
      if (usage.opcode == TB_OP_RD_REQ || usage.opcode == TB_OP_RD_OWN) begin
        problem($sformatf("CPL for cache tag %0d, a %s", tag, tb_msg_name(usage.opcode)));
        return;
      end
      if (usage.raw) begin
        take_raw(tag, TB_OP_CPL, status, '0, pin);
        return;
      end
      release_tag(tag);
      if (usage.opcode == TB_OP_WB) begin
        wb_cpls++;
        note(CE_WB_CPL, addr, usage.opcode, tag, status, usage.data, '1, lines[addr].state, lines[addr].dirty, pin);
      end else begin
        note(CE_WRITE_CPL, addr, usage.opcode, tag, status, usage.data, '0, lines[addr].state, lines[addr].dirty, pin);
      end
      if (usage.op >= 0) finish(usage.op, status, '0);
    endfunction

    function void take_raw(bit [7:0] tag, bit [3:0] opcode, bit [1:0] status, bit [511:0] data, longint pin);
      tb_tag_use_t usage = tag_use[tag];
      release_tag(tag);
      note(CE_RAW_RSP, usage.addr, opcode, tag, status, data, '0, state_of(usage.addr), dirty_of(usage.addr), pin);
      finish(usage.op, status, data);
    endfunction

    // Newest write-back of a line that waits for its CPL, and how many wait
    function int saved_wb(bit [39:0] addr, output bit [511:0] data);
      int count = 0;
      longint newest = -1;
      data = '0;
      foreach (tag_use[t]) begin
        if (tag_busy[t] && !tag_use[t].raw && tag_use[t].opcode == TB_OP_WB && tag_use[t].addr == addr) begin
          count++;
          if (tag_use[t].order > newest) begin
            newest = tag_use[t].order;
            data = tag_use[t].data;
          end
        end
      end
      return count;
    endfunction

    // Take back a write-back that is queued but not yet packed, so the line
    // is E dirty again. Sent after the answer it could only be stale.
    function void unsend_wb(bit [39:0] addr);
      for (int n = 0; n < out_q.size(); n++) begin
        int tag = out_q[n].tag;
        if (out_q[n].opcode != TB_OP_WB || tag_use[tag].raw || tag_use[tag].addr != addr) continue;
        lines[addr].state = TB_LS_E;
        lines[addr].dirty = 1'b1;
        lines[addr].data = out_q[n].data;
        out_q.delete(n);
        release_tag(tag);
        if (tag_use[tag].op >= 0) finish(tag_use[tag].op, TB_ST_OK, '0);
        return;
      end
    endfunction

    // BI_SNP: answer by the first row of the host obligations that applies
    function void take_snoop(bit [7:0] id, bit [39:0] addr, longint pin);
      tb_answer_t answer;
      bit [511:0] wb_data;
      int waiting;
      tb_line_state_e state;
      bit dirty;
      snoops++;
      if (id >= TB_SNOOP_IDS) problem($sformatf("BI_SNP with snoop id %0d", id));
      else if (snoop_open[id]) problem($sformatf("BI_SNP with snoop id %0d, which is not yet answered", id));
      else snoop_open[id] = 1'b1;
      if (member.size() > 0 && !member.exists(int'(addr >> (extent_log2 - 6))))
        problem($sformatf("BI_SNP for line %h of extent %0d, which this host is not a member of", addr,
                          addr >> (extent_log2 - 6)));
      touch(addr);
      if (swallow_snoops) begin
        swallowed++;
        note(CE_SNOOP, addr, TB_OP_EMPTY, id, TB_ST_OK, '0, '0, lines[addr].state, lines[addr].dirty, pin);
        return;
      end
      unsend_wb(addr);
      state = lines[addr].state;
      dirty = lines[addr].dirty;
      answer.message = '{opcode: TB_OP_BI_RSP, tag: id, status: TB_ST_OK, addr: '0, mask: '1, data: '0};
      answer.bad = 1'b0;
      waiting = saved_wb(addr, wb_data);
      if (waiting > 0) begin
        // A line of a shared extent is granted again only after the CPL of
        // its WB, so a snoop meets at most one WB and never an E line with one
        if (state == TB_LS_E)
          problem($sformatf("BI_SNP of line %h held E while its earlier WB waits for its CPL", addr));
        if (waiting > 1) problem($sformatf("BI_SNP of line %h while %0d of its WBs wait for their CPL", addr, waiting));
        answer.message.opcode = TB_OP_BI_RSP_DATA;
        answer.message.data = state == TB_LS_E && dirty ? lines[addr].data : wb_data;
      end else if (state == TB_LS_E && dirty) begin
        answer.message.opcode = TB_OP_BI_RSP_DATA;
        answer.message.data = lines[addr].data;
      end

      // Break the answer rules on request
      if (shared_data_answers > 0 && state == TB_LS_S && answer.message.opcode == TB_OP_BI_RSP) begin
        shared_data_answers--;
        answer.message.opcode = TB_OP_BI_RSP_DATA;
        answer.message.data = ~lines[addr].data;
        answer.bad = 1'b1;
      end
      if (bad_id_answers > 0) begin
        bad_id_answers--;
        answer.message.tag = id + 8'(TB_SNOOP_IDS);
        answer.bad = 1'b1;
      end
      if (answer.message.opcode == TB_OP_BI_RSP_DATA) snoop_data++;
      lines[addr].state = TB_LS_I;
      lines[addr].dirty = 1'b0;
      answer.addr = addr;
      answer.taken = now;
      answer.ready = now + $urandom_range(answer_delay_max, answer_delay_min);
      ans_q.push_back(answer);
      note(CE_SNOOP, addr, answer.message.opcode, id, TB_ST_OK, answer.message.data, '0, state, dirty, pin);
    endfunction

    // The agent packed an answer
    function void answered(tb_answer_t answer, longint pin);
      if (answer.message.tag < TB_SNOOP_IDS) snoop_open[answer.message.tag] = 1'b0;
      note(CE_ANSWER, answer.addr, answer.message.opcode, answer.message.tag, TB_ST_OK, answer.message.data, '0,
           TB_LS_I, 1'b0, pin);
    endfunction

    // Coherence lost: drop every line, dirty ones too, without a write-back
    function void drop_all();
      foreach (lines[addr]) begin
        if (lines[addr].state == TB_LS_I) continue;
        note(CE_DROP, addr, TB_OP_EMPTY, 0, TB_ST_OK, lines[addr].data, '0, lines[addr].state, lines[addr].dirty, now);
        lines[addr].state = TB_LS_I;
        lines[addr].dirty = 1'b0;
        drops++;
      end
    endfunction

    // A fresh bring-up: drop every line without writing it back, and give
    // up every request and answer of the old session
    function void lose_all();
      int lost[$];
      bit any = ops.size() > 0 || out_q.size() > 0 || ans_q.size() > 0 || outstanding() > 0;
      foreach (lines[addr]) any |= lines[addr].state != TB_LS_I;
      if (!any) return;
      foreach (ops[id]) lost.push_back(id);
      foreach (lost[i]) finish(lost[i], TB_ST_LOST, '0);
      tag_wait.delete();
      foreach (lines[addr]) begin
        lines[addr].state = TB_LS_I;
        lines[addr].dirty = 1'b0;
        lines[addr].reading = 1'b0;
        lines[addr].ops.delete();
      end
      for (int t = 0; t < 256; t++) if (tag_busy[t]) release_tag(t);
      for (int id = 0; id < TB_SNOOP_IDS; id++) snoop_open[id] = 1'b0;
      out_q.delete();
      ans_q.delete();
      note(CE_LOST, '0, TB_OP_EMPTY, 0, TB_ST_LOST, '0, '0, TB_LS_I, 1'b0, now);
    endfunction

  endclass

endpackage
