// Coherence checker

package jpm_tb_coh_pkg;

  import jpm_tb_pkg::*;
  import jpm_tb_ecc_pkg::*;
  import jpm_tb_model_pkg::*;

  localparam int COH_HOSTS = 4;
  localparam int BEATS_KEPT = 256;
  localparam int ANSWERS_KEPT = 64;

  // Messages of a failing host sent this close before its fail-stop may or may not have been taken
  localparam longint FAIL_WINDOW = 256;

  // A poison write caused by a fail-stop can be issued before the block's transmitter falls quiet
  localparam longint FAIL_SLACK = 64;

  typedef enum int {
    HOLD_I,
    HOLD_S,
    HOLD_E
  } hold_e;

  typedef enum int {
    HW_FULL,
    HW_PART,
    HW_WB,
    HW_SNOOP,
    HW_POISON
  } host_write_e;

  typedef enum int {
    CK_SWMR,
    CK_MEMBER,
    CK_SPURIOUS,
    CK_ANSWER,
    CK_READ,
    CK_ORDER,
    CK_WRITE,
    CK_LOST,
    CK_POISON,
    CK_KINDS
  } check_e;

  // What the hosts hold of one line, as their links show it
  typedef struct {
    hold_e state[COH_HOSTS];
    bit    recorded[COH_HOSTS];
    bit    read_out[COH_HOSTS];
  } view_t;

  // One AXI read of a line and whether every earlier dirty line had reached memory
  typedef struct {
    longint     cycle;
    line_data_t data;
    bit         good;
    bit         clean;
  } beat_t;

  // A host's data on its way to memory
  typedef struct {
    int          host;
    host_write_e kind;
    line_data_t  data;
    bit [63:0]   mask;
    longint      cycle;
    int          tag;
    bit          optional;
  } host_write_t;

  // A snoop answer as the host sent it
  typedef struct {
    int         id;
    longint     line;
    hold_e      prior;
    bit         with_data;
    line_data_t data;
    longint     cycle;
  } answer_t;

  // A poisoned write that nothing explained when it arrived
  typedef struct {
    longint line;
    longint cycle;
    bit     withdrawn;
  } stray_t;

  class jpm_tb_coh_check;

    jpm_tb_model model;
    string       name;
    int          errors = 0;
    int          found[CK_KINDS];
    int          max_messages = 40;
    bit          quiet = 0;
    longint      trace_line = -1;

    view_t       view[longint];
    line_data_t  memory[longint];
    beat_t       beats[longint][$];
    host_write_t pending[longint][$];
    longint      snoop_line[COH_HOSTS][TB_SNOOP_IDS];
    bit          snoop_out[COH_HOSTS][TB_SNOOP_IDS];
    hold_e       snoop_prior[COH_HOSTS][TB_SNOOP_IDS];
    answer_t     answers[COH_HOSTS][$];

    // Fail-stopped hosts and the poison they leave
    bit          sweeps = 1;
    bit          failed[COH_HOSTS];
    longint      failed_cycle[COH_HOSTS];
    bit          memory_poison[longint];
    stray_t      strays[$];
    longint      poisons_required;
    longint      poisons_written;
    longint      poisons_withdrawn;

    // Counts
    longint      grants[COH_HOSTS];
    longint      exclusive_grants[COH_HOSTS];
    longint      snoops[COH_HOSTS];
    longint      snoop_data[COH_HOSTS];
    longint      stale_wbs[COH_HOSTS];
    longint      writebacks[COH_HOSTS];
    longint      uncached_writes[COH_HOSTS];
    longint      reads_checked;
    longint      writes_checked;
    longint      rewrites;
    longint      sharer_data[COH_HOSTS];
    longint      zero_fills;

    // Coherence lost after a filter double-bit error, and the cycle the test saw LOST
    bit          lost = 0;
    longint      lost_cycle = -1;

    function new(jpm_tb_model model, string name = "coh");
      this.model = model;
      this.name = name;
      foreach (found[k]) found[k] = 0;
      for (int h = 0; h < COH_HOSTS; h++) begin
        grants[h] = 0;
        exclusive_grants[h] = 0;
        snoops[h] = 0;
        snoop_data[h] = 0;
        stale_wbs[h] = 0;
        writebacks[h] = 0;
        uncached_writes[h] = 0;
        for (int id = 0; id < TB_SNOOP_IDS; id++) snoop_out[h][id] = 0;
        failed[h] = 0;
        failed_cycle[h] = -1;
        sharer_data[h] = 0;
      end
      zero_fills = 0;
      poisons_required = 0;
      poisons_written = 0;
      poisons_withdrawn = 0;
      void'($value$plusargs("coh_sweeps=%d", sweeps));
    endfunction

    // Print every event of the traced line
    function void trace(longint line, longint cycle, string message);
      if (line == trace_line) $display("[%0d] %s line %h: %s", cycle, name, line, message);
    endfunction

    function void report(check_e kind, longint line, string message);
      errors++;
      found[kind]++;
      if (!quiet && errors <= max_messages) $display("ERROR %s %s line %h: %s", name, kind.name(), line, message);
    endfunction

    function view_t line_view(longint line);
      view_t fresh;
      if (view.exists(line)) return view[line];
      for (int h = 0; h < COH_HOSTS; h++) begin
        fresh.state[h] = HOLD_I;
        fresh.recorded[h] = 0;
        fresh.read_out[h] = 0;
      end
      return fresh;
    endfunction

    function line_data_t memory_value(longint line);
      return memory.exists(line) ? memory[line] : '0;
    endfunction

    // Single writer or many readers
    function void check_holders(longint line, string when);
      view_t entry = line_view(line);
      int exclusive = 0;
      int shared = 0;
      for (int h = 0; h < COH_HOSTS; h++) begin
        if (entry.state[h] == HOLD_E) exclusive++;
        if (entry.state[h] == HOLD_S) shared++;
      end
      if (exclusive > 1 || (exclusive == 1 && shared > 0)) begin
        report(CK_SWMR, line, $sformatf("%s: %0d E and %0d S holders", when, exclusive, shared));
      end
    endfunction

    // Dirty data sent before now that has not reached memory
    function int dirty_waiting(longint line, longint cycle);
      int count = 0;
      if (!pending.exists(line)) return 0;
      for (int k = 0; k < pending[line].size(); k++) begin
        if ((pending[line][k].kind == HW_SNOOP || pending[line][k].kind == HW_WB) && !pending[line][k].optional &&
            pending[line][k].cycle < cycle)
          count++;
      end
      return count;
    endfunction

    // Required poison decided before the given cycle and not yet written: the failed holder, COH_HOSTS for one that a
    // test declared, or -1
    function int poison_waiting(longint line, longint cycle);
      if (!pending.exists(line)) return -1;
      for (int k = 0; k < pending[line].size(); k++) begin
        if (pending[line][k].kind == HW_POISON && !pending[line][k].optional && pending[line][k].cycle < cycle)
          return pending[line][k].host;
      end
      return -1;
    endfunction

    // Events of a failed host from its fail-stop on never reach the block
    function string poison_cause(int holder);
      return holder < COH_HOSTS ? $sformatf("failed E holder %0d", holder) : "failed snoop data write";
    endfunction

    function bit dropped(int host, longint cycle);
      return failed[host] && cycle >= failed_cycle[host];
    endfunction

    // Host events

    // A raw WB of a test may be stale with no snoop data to show for it, so it need not reach memory
    function void request_sent(int host, tb_req_op_e op, longint line, line_data_t data, bit [63:0] mask,
                               longint cycle, int tag = -1, bit raw = 0);
      view_t entry = line_view(line);
      host_write_t write;
      trace(line, cycle, $sformatf("host %0d sends %s tag %0d data %h", host, op.name(), tag, data[63:0]));
      if (dropped(host, cycle)) return;
      write.host = host;
      write.data = data;
      write.mask = '1;
      write.cycle = cycle;
      write.tag = tag;
      write.optional = raw && op == TB_WB;
      case (op)
        TB_RD, TB_RD_OWN: begin
          entry.read_out[host] = 1;
          view[line] = entry;
          return;
        end
        TB_WR_FULL: write.kind = HW_FULL;
        TB_WR_PART: begin
          write.kind = HW_PART;
          write.mask = mask;
        end
        default: begin
          // A WB decided before a snoop that the host has already answered is stale by the rule table
          write.kind = HW_WB;
          writebacks[host]++;
          if (entry.state[host] != HOLD_E) begin
            stale_wbs[host]++;
            return;
          end
          entry.state[host] = HOLD_I;
          view[line] = entry;
        end
      endcase
      if (op != TB_WB) uncached_writes[host]++;
      pending[line].push_back(write);
    endfunction

    function void response_seen(int host, tb_req_op_e op, longint line, bit [1:0] status, line_data_t data,
                                longint sent_cycle, longint cycle, int tag = -1);
      view_t entry = line_view(line);
      trace(line, cycle, $sformatf("host %0d gets the response of %s tag %0d, status %0d data %h", host, op.name(), tag,
                                   status, data[63:0]));

      // A write refused by translation never reaches memory
      if (op != TB_RD && op != TB_RD_OWN && status == TB_ST_ERROR && tag >= 0 && pending.exists(line)) begin
        for (int k = 0; k < pending[line].size(); k++) begin
          if (pending[line][k].host == host && pending[line][k].tag == tag && pending[line][k].kind != HW_SNOOP) begin
            pending[line].delete(k);
            break;
          end
        end
      end
      if (op == TB_WB) begin
        // The filter no longer names a host whose WB is done. A WB that
        // translation refused never reached the filter, which still names
        // the host if it held a grant.
        if (status != TB_ST_ERROR) entry.recorded[host] = 0;
        view[line] = entry;
        return;
      end
      if (op != TB_RD && op != TB_RD_OWN) return;
      if (lost && status == TB_ST_OK && sent_cycle >= lost_cycle)
        report(CK_READ, line, $sformatf("host %0d granted the line by a read sent after coherence was lost", host));
      entry.read_out[host] = 0;
      entry.recorded[host] = 1;
      if (status != TB_ST_OK) begin
        entry.state[host] = HOLD_I;
        view[line] = entry;
        if (status == TB_ST_POISON) check_poison_read(host, line, sent_cycle, cycle);
        return;
      end
      for (int h = 0; h < COH_HOSTS; h++) begin
        if (h == host) continue;
        if (op == TB_RD_OWN && entry.state[h] != HOLD_I)
          report(CK_SWMR, line, $sformatf("host %0d granted E while host %0d holds %s", host, h,
                                          entry.state[h].name()));
        if (op == TB_RD && entry.state[h] == HOLD_E)
          report(CK_SWMR, line, $sformatf("host %0d granted S while host %0d holds E", host, h));
      end
      entry.state[host] = op == TB_RD_OWN ? HOLD_E : HOLD_S;
      view[line] = entry;
      grants[host]++;
      if (op == TB_RD_OWN) exclusive_grants[host]++;
      check_holders(line, "grant");
      check_read(host, line, data, sent_cycle, cycle);
    endfunction

    // POISON needs an uncorrectable R beat between the request and the response
    function void check_poison_read(int host, longint line, longint sent_cycle, longint cycle);
      reads_checked++;
      if (beats.exists(line)) begin
        for (int k = 0; k < beats[line].size(); k++) begin
          if (beats[line][k].cycle >= sent_cycle && beats[line][k].cycle <= cycle && !beats[line][k].good) return;
        end
      end
      report(CK_POISON, line, $sformatf("host %0d read POISON, though no R beat since cycle %0d was uncorrectable",
                                        host, sent_cycle));
    endfunction

    // The data must be what memory held at one of the read's R beats, with no dirty line waiting then
    function void check_read(int host, longint line, line_data_t data, longint sent_cycle, longint cycle);
      bit matched = 0;
      bit matched_early = 0;
      int holder = poison_waiting(line, cycle);
      reads_checked++;
      if (holder >= 0 && holder != host) begin
        report(CK_POISON, line, $sformatf("host %0d read good data while the poison of the %s waits", host,
                                          poison_cause(holder)));
        return;
      end
      if (beats.exists(line)) begin
        for (int k = 0; k < beats[line].size(); k++) begin
          beat_t beat = beats[line][k];
          if (beat.cycle < sent_cycle || beat.cycle > cycle || !beat.good || beat.data != data) continue;
          if (beat.clean) matched = 1;
          else matched_early = 1;
        end
      end
      if (matched) return;
      if (matched_early) begin
        report(CK_ORDER, line, $sformatf("host %0d read data that memory gave while dirty data of the line waited",
                                         host));
      end else begin
        report(CK_READ, line, $sformatf("host %0d read data that no R beat gave since cycle %0d\n  seen   %h\n  memory %h",
                                        host, sent_cycle, data, memory_value(line)));
      end
    endfunction

    function void snoop_seen(int host, int id, bit [39:0] host_line, longint cycle);
      longint line = model.shared_line(host, host_line);
      view_t entry;
      snoops[host]++;
      if (id < 0 || id >= TB_SNOOP_IDS) begin
        report(CK_MEMBER, host_line, $sformatf("host %0d snooped with id %0d", host, id));
        return;
      end
      if (snoop_out[host][id]) report(CK_SPURIOUS, line, $sformatf("host %0d snooped with id %0d, already outstanding",
                                                                    host, id));
      snoop_out[host][id] = 1;
      snoop_line[host][id] = line;
      if (line < 0) begin
        report(CK_MEMBER, host_line, $sformatf("host %0d snooped at a line of no shared extent it is a member of", host));
        return;
      end
      entry = line_view(line);
      trace(line, cycle, $sformatf("host %0d snooped, id %0d, holding %s", host, id, entry.state[host].name()));
      if (!entry.recorded[host])
        report(CK_SPURIOUS, line, $sformatf("host %0d snooped with no grant since its last snoop", host));
      check_holders(line, "snoop");
      snoop_prior[host][id] = entry.state[host];
      entry.state[host] = HOLD_I;
      entry.recorded[host] = 0;
      view[line] = entry;
    endfunction

    function void answer_sent(int host, int id, bit with_data, line_data_t data, longint cycle);
      longint line;
      bit wb_waiting = 0;
      if (dropped(host, cycle)) return;
      if (id < 0 || id >= TB_SNOOP_IDS || !snoop_out[host][id]) begin
        report(CK_ANSWER, -1, $sformatf("host %0d answered snoop id %0d, which it was not sent", host, id));
        return;
      end
      snoop_out[host][id] = 0;
      line = snoop_line[host][id];
      if (line < 0) return;
      answers[host].push_back('{id, line, snoop_prior[host][id], with_data, data, cycle});
      while (answers[host].size() > ANSWERS_KEPT) void'(answers[host].pop_front());
      trace(line, cycle, $sformatf("host %0d answers id %0d %s %h", host, id, with_data ? "with data" : "without data",
                                   data[63:0]));
      if (!with_data) return;
      snoop_data[host]++;

      // A crossed WB is dropped as stale, and its data travels as snoop data
      if (pending.exists(line)) begin
        for (int k = 0; k < pending[line].size(); k++) begin
          if (pending[line][k].kind == HW_WB && pending[line][k].host == host && !pending[line][k].optional) begin
            if (pending[line][k].data != data)
              report(CK_ANSWER, line, $sformatf("host %0d answered with data other than its waiting WB", host));
            pending[line].delete(k);
            stale_wbs[host]++;
            wb_waiting = 1;
            break;
          end
        end
      end
      if (!wb_waiting && snoop_prior[host][id] != HOLD_E)
        report(CK_ANSWER, line, $sformatf("host %0d sent snoop data for a line it was not granted E", host));

      // Drop the data of a sharer, as the block does before it fail-stops the host
      if (!wb_waiting && snoop_prior[host][id] == HOLD_S) begin
        sharer_data[host]++;
        return;
      end
      pending[line].push_back('{host, HW_SNOOP, data, '1, cycle, -1, 0});
    endfunction

    // Memory events

    function void axi_read(int port, longint port_line, line_data_t data, line_user_t user, longint cycle);
      longint line = device_line(port, port_line);
      beat_t beat;
      line_data_t corrected;
      int device;
      if (!model.is_shared_line(line)) return;
      beat.cycle = cycle;
      beat.good = decode_line(data, user, corrected, device) != DEC_UNCORRECTABLE;
      beat.data = corrected;
      beat.clean = dirty_waiting(line, cycle) == 0;
      trace(line, cycle, $sformatf("R beat %h", corrected[63:0]));
      beats[line].push_back(beat);
      while (beats[line].size() > BEATS_KEPT) void'(beats[line].pop_front());
    endfunction

    function void axi_write(int port, longint port_line, line_data_t data, line_user_t user, longint cycle);
      longint line = device_line(port, port_line);
      line_data_t current;
      int hit = -1;
      if (!model.is_shared_line(line)) return;
      writes_checked++;
      current = memory_value(line);
      trace(line, cycle, $sformatf("write %h", data[63:0]));
      if (user != encode_line(data)) begin
        poison_written(line, data, cycle);
        return;
      end
      if (pending.exists(line)) begin
        for (int k = 0; k < pending[line].size(); k++) begin
          host_write_t write = pending[line][k];
          line_data_t expected = write.data;
          if (write.kind == HW_PART) begin
            expected = current;
            for (int b = 0; b < 64; b++) if (write.mask[b]) expected[8*b+:8] = write.data[8*b+:8];
          end
          if (expected == data) begin
            hit = k;
            break;
          end
        end
      end
      if (hit < 0 && zero_fill_due(line) && data == '0) begin
        zero_fill(line, cycle);
        return;
      end
      if (hit >= 0) begin
        if (lost && pending[line][hit].kind != HW_SNOOP && pending[line][hit].cycle >= lost_cycle)
          report(CK_WRITE, line, $sformatf("%s of host %0d sent after coherence was lost reached memory",
                                           pending[line][hit].kind.name(), pending[line][hit].host));
        pending[line].delete(hit);
      end else if (data == current) begin
        rewrites++;
      end else begin
        report(CK_WRITE, line, $sformatf("write matches no host's data\n  written %h\n  memory  %h", data, current));
      end
      memory[line] = data;
      memory_poison[line] = 0;
      if (dirty_waiting(line, cycle) != 0)
        report(CK_ORDER, line, "write reached memory ahead of dirty data sent earlier");
      if (hit >= 0 && poison_waiting(line, cycle) >= 0)
        report(CK_POISON, line, $sformatf("write reached memory ahead of the poison of the %s",
                                          poison_cause(poison_waiting(line, cycle))));
    endfunction

    // Every member of the line's extent is LEAVING, so the last leave may end and its zero-fill start before a
    // register poll shows it
    function bit zero_fill_due(longint line);
      longint device_extent = line >> (model.extent_log2 - 6);
      bit [COH_HOSTS-1:0] members = model.share[device_extent].members;
      return members != 0 && (members & ~model.share[device_extent].leaving) == 0;
    endfunction

    // The zero-fill comes only once every host is out of the line and all data sent to it has been written
    function void zero_fill(longint line, longint cycle);
      view_t entry = line_view(line);
      trace(line, cycle, "zero-fill of the last leave");
      zero_fills++;
      for (int h = 0; h < COH_HOSTS; h++) begin
        if (entry.state[h] != HOLD_I || entry.read_out[h])
          report(CK_MEMBER, line, $sformatf("zero-fill of the last leave while host %0d still %s the line", h,
                                            entry.read_out[h] ? "reads" : $sformatf("holds %s",
                                            entry.state[h].name())));
      end
      if (pending.exists(line)) begin
        for (int k = 0; k < pending[line].size(); k++) begin
          if (pending[line][k].optional || pending[line][k].kind == HW_POISON) continue;
          report(CK_LOST, line, $sformatf("zero-fill of the last leave ahead of the %s of host %0d sent at cycle %0d",
                                          pending[line][k].kind.name(), pending[line][k].host,
                                          pending[line][k].cycle));
        end
      end
      memory[line] = '0;
      memory_poison[line] = 0;
    endfunction

    // A poisoned write must be one that a failed holder or a test asked for, or rewrite a line already poisoned
    function void poison_written(longint line, line_data_t data, longint cycle);
      bit was_poisoned = memory_poison.exists(line) && memory_poison[line];
      memory[line] = data;
      memory_poison[line] = 1;
      // Take a required poison before an optional one
      if (pending.exists(line)) begin
        for (int pass = 0; pass < 2; pass++) begin
          for (int k = 0; k < pending[line].size(); k++) begin
            if (pending[line][k].kind != HW_POISON || pending[line][k].optional != pass) continue;
            trace(line, cycle, $sformatf("poison of host %0d written", pending[line][k].host));
            pending[line].delete(k);
            if (pass == 0) poisons_written++;
            return;
          end
        end
      end
      if (was_poisoned) begin
        trace(line, cycle, "poisoned line written poisoned again");
        return;
      end
      trace(line, cycle, "poisoned write that no failed holder explains");
      strays.push_back('{line, cycle, 0});
      report(CK_WRITE, line, "poisoned line written, and no fail-stop or failed snoop data write known so far explains it");
    endfunction

    // A test that makes a snoop data write fail, or flips a snoop data slot, declares the poison write
    function void expect_poison(longint line, longint cycle, bit required);
      add_poison(line, COH_HOSTS, cycle, !required);
    endfunction

    // Take back a stray poisoned write that this poison explains, or wait for it
    function void add_poison(longint line, int host, longint cycle, bit optional);
      foreach (strays[k]) begin
        if (strays[k].withdrawn || strays[k].line != line || strays[k].cycle < cycle - FAIL_SLACK) continue;
        strays[k].withdrawn = 1;
        errors--;
        found[CK_WRITE]--;
        if (!optional) poisons_withdrawn++;
        if (!quiet) $display("%s line %h: the poisoned write at cycle %0d is explained after all, and its CK_WRITE is withdrawn",
                             name, line, strays[k].cycle);
        if (!optional) poisons_required++;
        return;
      end
      if (!optional) poisons_required++;
      pending[line].push_back('{host, HW_POISON, '0, '0, cycle, -1, optional});
    endfunction

    // A member's port fail-stopped in the given cycle. Its E lines must be written poisoned, and its S lines are
    // dropped. Messages it sent late may or may not have been taken, so what depends on them is optional.
    function void host_failed(int host, longint cycle);
      bit required[longint];
      bit optional[longint];
      if (failed[host]) return;
      failed[host] = 1;
      failed_cycle[host] = cycle;

      // Lines held E, and lines that the filter may still record E, such as reads in flight or reads answered with
      // POISON or ERROR. While coherence is lost no sweep runs for the host, so none of them is poisoned.
      if (!lost) foreach (view[line]) begin
        if (view[line].state[host] == HOLD_E) required[line] = 1;
        else if (view[line].read_out[host] || (view[line].recorded[host] && view[line].state[host] == HOLD_I))
          optional[line] = 1;
      end

      // Snoops that went unanswered
      for (int id = 0; id < TB_SNOOP_IDS; id++) begin
        if (!snoop_out[host][id]) continue;
        snoop_out[host][id] = 0;
        if (snoop_line[host][id] >= 0 && snoop_prior[host][id] == HOLD_E) required[snoop_line[host][id]] = 1;
      end

      // Answers sent close to the fail-stop, or after it
      for (int k = 0; k < answers[host].size(); k++) begin
        answer_t answer = answers[host][k];
        bit late = answer.cycle >= cycle;
        if (answer.cycle < cycle - FAIL_WINDOW || (answer.prior != HOLD_E && !answer.with_data)) continue;
        if (answer.prior == HOLD_S) continue;
        if (answer.with_data) forget_write(answer.line, host, HW_SNOOP, answer.cycle, late);
        if (late) required[answer.line] = 1;
        else optional[answer.line] = 1;
      end

      // Writes sent close to the fail-stop, or after it
      foreach (pending[line]) begin
        for (int k = pending[line].size() - 1; k >= 0; k--) begin
          host_write_t write = pending[line][k];
          if (write.host != host || write.kind == HW_POISON || write.cycle < cycle - FAIL_WINDOW) continue;
          if (write.kind == HW_WB) begin
            if (write.cycle >= cycle) required[line] = 1;
            else optional[line] = 1;
          end
          if (write.cycle >= cycle) pending[line].delete(k);
          else pending[line][k].optional = 1;
        end
      end

      // Empty the host's view, as its cache will be after the restart
      foreach (view[line]) begin
        view[line].state[host] = HOLD_I;
        view[line].recorded[host] = 0;
        view[line].read_out[host] = 0;
      end
      foreach (required[line]) begin
        trace(line, cycle, $sformatf("host %0d fail-stopped holding the line E, so it must be written poisoned", host));
        add_poison(line, host, cycle, 0);
      end
      foreach (optional[line]) begin
        if (required.exists(line)) continue;
        trace(line, cycle, $sformatf("host %0d fail-stopped with a message of the line in flight, so it may be written poisoned",
                                     host));
        add_poison(line, host, cycle, 1);
      end
    endfunction

    // The host's port is running again with an empty cache
    function void host_restarted(int host);
      failed[host] = 0;
      answers[host].delete();
    endfunction

    // A leave ended. The sweep has snooped the host out of every line of the extent. After the last member the
    // extent is zero-filled, so nothing of it may still be on its way to memory.
    function void leave_ended(int host, int device_extent);
      int shift = model.extent_log2 - 6;
      bit last = !model.is_shared_line(longint'(device_extent) << shift);
      longint gone[$];
      foreach (view[line]) begin
        if ((line >> shift) != device_extent) continue;
        if (view[line].state[host] != HOLD_I || view[line].read_out[host])
          report(CK_MEMBER, line, $sformatf("host %0d left the extent while it still %s the line", host,
                                            view[line].read_out[host] ? "reads" : $sformatf("holds %s",
                                            view[line].state[host].name())));
        view[line].state[host] = HOLD_I;
        view[line].recorded[host] = 0;
        view[line].read_out[host] = 0;
      end
      if (!last) return;
      foreach (pending[line]) begin
        if ((line >> shift) != device_extent) continue;
        for (int k = 0; k < pending[line].size(); k++) begin
          if (pending[line][k].optional || pending[line][k].kind == HW_POISON) continue;
          report(CK_LOST, line, $sformatf("%s of host %0d sent at cycle %0d had not reached memory when the last member left",
                                          pending[line][k].kind.name(), pending[line][k].host, pending[line][k].cycle));
        end
      end
      foreach (view[line]) if ((line >> shift) == device_extent) gone.push_back(line);
      foreach (pending[line]) if ((line >> shift) == device_extent) gone.push_back(line);
      foreach (memory[line]) if ((line >> shift) == device_extent) gone.push_back(line);
      foreach (gone[k]) begin
        view.delete(gone[k]);
        pending.delete(gone[k]);
        memory.delete(gone[k]);
        memory_poison.delete(gone[k]);
        beats.delete(gone[k]);
      end
    endfunction

    // COH_STATUS.LOST read 1 in this cycle, so later requests of shared lines must neither be granted nor written.
    // A sweep tracker whose lookup comes after the error writes no poison, and the test cannot tell which lookups
    // came first, so every poison still due becomes optional.
    function void coherence_lost(longint cycle);
      lost = 1;
      lost_cycle = cycle;
      foreach (pending[line]) begin
        for (int k = 0; k < pending[line].size(); k++) begin
          if (pending[line][k].kind != HW_POISON || pending[line][k].optional) continue;
          pending[line][k].optional = 1;
          poisons_required--;
        end
      end
    endfunction

    // Every member has left and LOST reads 0 again
    function void coherence_back();
      lost = 0;
      lost_cycle = -1;
    endfunction

    // After the loss a host drops its lines of shared extents, as the host obligations require
    function void lines_dropped(int host);
      foreach (view[line]) begin
        view[line].state[host] = HOLD_I;
        view[line].recorded[host] = 0;
      end
    endfunction

    // Drop, or make optional, a host's write sent close to its fail-stop
    function void forget_write(longint line, int host, host_write_e kind, longint cycle, bit drop);
      if (!pending.exists(line)) return;
      for (int k = 0; k < pending[line].size(); k++) begin
        if (pending[line][k].host != host || pending[line][k].kind != kind || pending[line][k].cycle != cycle) continue;
        if (drop) pending[line].delete(k);
        else pending[line][k].optional = 1;
        return;
      end
    endfunction

    function longint device_line(int port, longint port_line);
      return ((port_line >> 2) << 4) | (longint'(port) << 2) | (port_line & 3);
    endfunction

    // Every host write must have reached memory or been dropped as stale
    function void final_check();
      foreach (pending[line]) begin
        for (int k = 0; k < pending[line].size(); k++) begin
          if (pending[line][k].optional) continue;
          if (pending[line][k].kind == HW_POISON) begin
            if (sweeps || pending[line][k].host == COH_HOSTS)
              report(CK_POISON, line, $sformatf("the poison of the %s, due from cycle %0d, was never written",
                                                poison_cause(pending[line][k].host), pending[line][k].cycle));
            continue;
          end
          report(CK_LOST, line, $sformatf("%s of host %0d sent at cycle %0d never reached memory",
                                          pending[line][k].kind.name(), pending[line][k].host,
                                          pending[line][k].cycle));
        end
      end
    endfunction

    function string summary();
      longint total_grants = 0;
      longint total_snoops = 0;
      longint total_data = 0;
      longint total_stale = 0;
      for (int h = 0; h < COH_HOSTS; h++) begin
        total_grants += grants[h];
        total_snoops += snoops[h];
        total_data += snoop_data[h];
        total_stale += stale_wbs[h];
      end
      return $sformatf("%0d grants, %0d snoops, %0d snoop data, %0d stale WBs, %0d reads and %0d writes checked, %0d errors",
                       total_grants, total_snoops, total_data, total_stale, reads_checked, writes_checked, errors);
    endfunction

  endclass

  // Self-test scenario: one line of a shared extent passed between hosts 0 and 1
  typedef enum int {
    SC_CLEAN,
    SC_NO_SNOOP,
    SC_NON_MEMBER,
    SC_NEVER_GRANTED,
    SC_SHARER_DATA,
    SC_BAD_DATA,
    SC_EARLY_READ,
    SC_FOREIGN_WRITE,
    SC_LOST_WB,
    SC_STALE_WB,
    SC_EARLY_WRITE,
    SC_FAILED_HOLDER,
    SC_LATE_FAIL,
    SC_MISSING_POISON,
    SC_STRAY_POISON,
    SC_LEAVE_CLEAN,
    SC_LEAVE_HOLDING,
    SC_ZERO_FILL,
    SC_ZERO_FILL_EARLY,
    SC_KINDS
  } scenario_e;

  function automatic line_data_t scenario_data(int seed);
    line_data_t data;
    for (int w = 0; w < 16; w++) data[32*w+:32] = 32'(seed * 32'h9E37_79B1 + w * 32'h85EB_CA6B);
    return data;
  endfunction

  // Run the scenario with one event corrupted and return the checker
  function automatic jpm_tb_coh_check run_scenario(jpm_tb_model model, scenario_e scenario);
    jpm_tb_coh_check check = new(model, $sformatf("coh self-test %s", scenario.name()));
    bit [39:0] line0 = model.host_line(1, 3);
    bit [39:0] line1 = model.host_line(5, 3);
    bit [39:0] line3 = model.host_line(7, 3);
    longint line = model.shared_line(0, line0);
    int port = int'((line >> 2) & 3);
    longint port_line = ((line >> 4) << 2) | (line & 3);
    line_data_t zero = '0;
    line_data_t d1 = scenario_data(1);
    line_data_t d2 = scenario_data(2);
    line_data_t d3 = scenario_data(3);
    line_data_t part = scenario_data(4);
    bit [63:0] mask = 64'h00FF_0000_F0F0_0001;
    line_data_t merged = d1;
    line_data_t seen;
    check.quiet = 1;
    for (int b = 0; b < 64; b++) if (mask[b]) merged[8*b+:8] = part[8*b+:8];

    // Host 0 takes the line E and writes d1 in its cache
    check.request_sent(0, TB_RD_OWN, line, zero, '0, 10);
    check.axi_read(port, port_line, zero, encode_line(zero), 20);
    check.response_seen(0, TB_RD_OWN, line, TB_ST_OK, zero, 10, 30);

    // Host 1 reads, host 0 gives up d1
    check.request_sent(1, TB_RD, line, zero, '0, 40);
    if (scenario != SC_NO_SNOOP) begin
      check.snoop_seen(0, 3, line0, 50);
      check.answer_sent(0, 3, 1, d1, 60);
      if (scenario == SC_EARLY_READ) begin
        check.axi_read(port, port_line, zero, encode_line(zero), 62);
      end
      if (scenario == SC_EARLY_WRITE) check.axi_write(port, port_line, zero, encode_line(zero), 65);
      seen = scenario == SC_FOREIGN_WRITE ? d1 ^ 1 : d1;
      check.axi_write(port, port_line, seen, encode_line(seen), 70);
      check.axi_read(port, port_line, d1, encode_line(d1), 80);
    end
    if (scenario == SC_NON_MEMBER) check.snoop_seen(2, 9, model.host_line(1, 3), 85);
    if (scenario == SC_NEVER_GRANTED) check.snoop_seen(3, 9, line3, 85);
    seen = (scenario == SC_NO_SNOOP || scenario == SC_EARLY_READ) ? zero : d1;
    if (scenario == SC_BAD_DATA) seen[100] = !seen[100];
    check.response_seen(1, TB_RD, line, TB_ST_OK, seen, 40, 90);
    if (scenario == SC_NO_SNOOP || scenario == SC_EARLY_READ) return check;

    // Host 0 reads again, so both share it
    check.request_sent(0, TB_RD, line, zero, '0, 100);
    check.axi_read(port, port_line, d1, encode_line(d1), 110);
    check.response_seen(0, TB_RD, line, TB_ST_OK, d1, 100, 120);

    // Host 1 writes part of the line uncached, and both sharers are snooped
    check.request_sent(1, TB_WR_PART, line, part, mask, 130);
    check.snoop_seen(0, 4, line0, 140);
    check.answer_sent(0, 4, 0, zero, 142);
    check.snoop_seen(1, 5, line1, 140);
    check.answer_sent(1, 5, scenario == SC_SHARER_DATA, d1, 142);
    check.axi_write(port, port_line, merged, encode_line(merged), 150);
    check.response_seen(1, TB_WR_PART, line, TB_ST_OK, zero, 130, 160);
    if (scenario == SC_SHARER_DATA) begin
      check.final_check();
      return check;
    end

    // Host 1 takes it E and writes d2 back, which crosses host 0's RD_OWN
    check.request_sent(1, TB_RD_OWN, line, zero, '0, 200);
    check.axi_read(port, port_line, merged, encode_line(merged), 210);
    check.response_seen(1, TB_RD_OWN, line, TB_ST_OK, merged, 200, 220);
    check.request_sent(1, TB_WB, line, d2, '1, 230);
    check.request_sent(0, TB_RD_OWN, line, zero, '0, 235);
    check.snoop_seen(1, 6, line1, 240);
    check.answer_sent(1, 6, 1, d2, 245);
    check.axi_write(port, port_line, d2, encode_line(d2), 250);
    check.axi_read(port, port_line, d2, encode_line(d2), 260);
    check.response_seen(0, TB_RD_OWN, line, TB_ST_OK, d2, 235, 270);
    check.response_seen(1, TB_WB, line, TB_ST_OK, zero, 230, 280);

    // Host 0 writes d3 back
    check.request_sent(0, TB_WB, line, d3, '1, 290);
    if (scenario != SC_LOST_WB) check.axi_write(port, port_line, d3, encode_line(d3), 295);
    if (scenario == SC_STALE_WB) check.axi_write(port, port_line, d2, encode_line(d2), 298);
    check.response_seen(0, TB_WB, line, TB_ST_OK, zero, 290, 300);

    // Host 1 takes it E and writes d1 back, but answers a snoop before the WB leaves, so the WB is stale
    check.request_sent(1, TB_RD_OWN, line, zero, '0, 310);
    check.axi_read(port, port_line, d3, encode_line(d3), 320);
    check.response_seen(1, TB_RD_OWN, line, TB_ST_OK, d3, 310, 325);
    check.snoop_seen(1, 7, line1, 330);
    check.answer_sent(1, 7, 1, d1, 331);
    check.request_sent(1, TB_WB, line, d1, '1, 331);
    check.axi_write(port, port_line, d1, encode_line(d1), 340);
    check.response_seen(1, TB_WB, line, TB_ST_OK, zero, 331, 350);
    check.final_check();
    return check;
  endfunction

  // Host 0 holds the line E when its port fail-stops, and host 1 then takes it
  function automatic jpm_tb_coh_check run_poison_scenario(jpm_tb_model model, scenario_e scenario);
    jpm_tb_coh_check check = new(model, $sformatf("coh self-test %s", scenario.name()));
    bit [39:0] line0 = model.host_line(1, 3);
    longint line = model.shared_line(0, line0);
    int port = int'((line >> 2) & 3);
    longint port_line = ((line >> 4) << 2) | (line & 3);
    line_data_t zero = '0;
    line_data_t d1 = scenario_data(1);
    line_data_t lost = scenario_data(6);
    line_user_t bad = ~encode_line(lost);
    check.quiet = 1;

    // Host 0 takes the line E and host 1 asks for it
    check.request_sent(0, TB_RD_OWN, line, zero, '0, 10);
    check.axi_read(port, port_line, zero, encode_line(zero), 20);
    check.response_seen(0, TB_RD_OWN, line, TB_ST_OK, zero, 10, 30);
    check.request_sent(1, TB_RD_OWN, line, zero, '0, 40);

    // Host 0 fails, and its line is written poisoned before host 1 reads it
    if (scenario == SC_STRAY_POISON) begin
      check.axi_write(port, port_line, lost, bad, 60);
      check.axi_read(port, port_line, lost, bad, 70);
      check.response_seen(1, TB_RD_OWN, line, TB_ST_POISON, zero, 40, 80);
      return check;
    end
    if (scenario != SC_LATE_FAIL) check.host_failed(0, 50);
    if (scenario != SC_MISSING_POISON) begin
      check.axi_write(port, port_line, lost, bad, 60);
      check.axi_read(port, port_line, lost, bad, 70);
      check.response_seen(1, TB_RD_OWN, line, TB_ST_POISON, zero, 40, 80);
    end else begin
      check.axi_read(port, port_line, zero, encode_line(zero), 70);
      check.response_seen(1, TB_RD_OWN, line, TB_ST_OK, zero, 40, 80);
    end
    if (scenario == SC_LATE_FAIL) check.host_failed(0, 50);

    // Host 1 makes the line good with a full write and reads it
    check.request_sent(1, TB_WR_FULL, line, d1, '1, 90);
    check.axi_write(port, port_line, d1, encode_line(d1), 100);
    check.response_seen(1, TB_WR_FULL, line, TB_ST_OK, zero, 90, 110);
    check.request_sent(1, TB_RD, line, zero, '0, 120);
    check.axi_read(port, port_line, d1, encode_line(d1), 130);
    check.response_seen(1, TB_RD, line, TB_ST_OK, d1, 120, 140);
    check.final_check();
    return check;
  endfunction

  // Host 0 holds the line E dirty and leaves the extent, which hosts 1 and 3 keep
  function automatic jpm_tb_coh_check run_leave_scenario(jpm_tb_model model, scenario_e scenario);
    jpm_tb_coh_check check = new(model, $sformatf("coh self-test %s", scenario.name()));
    bit [39:0] line0 = model.host_line(1, 3);
    longint line = model.shared_line(0, line0);
    int port = int'((line >> 2) & 3);
    longint port_line = ((line >> 4) << 2) | (line & 3);
    int device_extent = int'(line >> (model.extent_log2 - 6));
    line_data_t zero = '0;
    line_data_t d1 = scenario_data(1);
    check.quiet = 1;
    check.request_sent(0, TB_RD_OWN, line, zero, '0, 10);
    check.axi_read(port, port_line, zero, encode_line(zero), 20);
    check.response_seen(0, TB_RD_OWN, line, TB_ST_OK, zero, 10, 30);

    // The leave sweep snoops host 0 and writes its data, unless it is missed
    if (scenario == SC_LEAVE_CLEAN) begin
      check.snoop_seen(0, 2, line0, 50);
      check.answer_sent(0, 2, 1, d1, 60);
      check.axi_write(port, port_line, d1, encode_line(d1), 70);
    end
    check.leave_ended(0, device_extent);

    // Host 1 reads the line
    check.request_sent(1, TB_RD, line, zero, '0, 80);
    check.axi_read(port, port_line, d1, encode_line(d1), 90);
    check.response_seen(1, TB_RD, line, TB_ST_OK, d1, 80, 100);
    check.final_check();
    return check;
  endfunction

  // Every member is LEAVING. The sweep writes host 0's snoop data and the zero-fill follows, or overtakes it
  function automatic jpm_tb_coh_check run_zero_fill_scenario(jpm_tb_model model, scenario_e scenario);
    jpm_tb_coh_check check = new(model, $sformatf("coh self-test %s", scenario.name()));
    bit [39:0] line0 = model.host_line(1, 3);
    longint line = model.shared_line(0, line0);
    int port = int'((line >> 2) & 3);
    longint port_line = ((line >> 4) << 2) | (line & 3);
    int device_extent = int'(line >> (model.extent_log2 - 6));
    bit [3:0] leaving = model.share[device_extent].leaving;
    line_data_t zero = '0;
    line_data_t d1 = scenario_data(1);
    check.quiet = 1;
    check.request_sent(0, TB_RD_OWN, line, zero, '0, 10);
    check.axi_read(port, port_line, zero, encode_line(zero), 20);
    check.response_seen(0, TB_RD_OWN, line, TB_ST_OK, zero, 10, 30);

    model.share[device_extent].leaving = model.share[device_extent].members;
    check.snoop_seen(0, 2, line0, 50);
    check.answer_sent(0, 2, 1, d1, 60);
    if (scenario == SC_ZERO_FILL) check.axi_write(port, port_line, d1, encode_line(d1), 70);
    check.axi_write(port, port_line, zero, encode_line(zero), 80);
    model.share[device_extent].leaving = leaving;
    check.final_check();
    return check;
  endfunction

  // Each corrupted scenario must raise its own check, and the clean one none
  function automatic int coh_self_test();
    jpm_tb_model model = new(12, 14);
    int failures = 0;
    check_e wanted[SC_KINDS];
    wanted[SC_CLEAN] = CK_KINDS;
    wanted[SC_NO_SNOOP] = CK_SWMR;
    wanted[SC_NON_MEMBER] = CK_MEMBER;
    wanted[SC_NEVER_GRANTED] = CK_SPURIOUS;
    wanted[SC_SHARER_DATA] = CK_ANSWER;
    wanted[SC_BAD_DATA] = CK_READ;
    wanted[SC_EARLY_READ] = CK_ORDER;
    wanted[SC_FOREIGN_WRITE] = CK_WRITE;
    wanted[SC_LOST_WB] = CK_LOST;
    wanted[SC_STALE_WB] = CK_WRITE;
    wanted[SC_EARLY_WRITE] = CK_ORDER;
    wanted[SC_FAILED_HOLDER] = CK_KINDS;
    wanted[SC_LATE_FAIL] = CK_KINDS;
    wanted[SC_MISSING_POISON] = CK_POISON;
    wanted[SC_STRAY_POISON] = CK_WRITE;
    wanted[SC_LEAVE_CLEAN] = CK_KINDS;
    wanted[SC_LEAVE_HOLDING] = CK_MEMBER;
    wanted[SC_ZERO_FILL] = CK_KINDS;
    wanted[SC_ZERO_FILL_EARLY] = CK_LOST;

    // Extent 2 shared by hosts 0 and 1, and read-only by host 3
    model.end_shared_map(0, 1, 2, 1, 1);
    model.end_shared_map(1, 5, 2, 1, 1);
    model.end_shared_map(3, 7, 2, 0, 1);
    for (int k = 0; k < SC_KINDS; k++) begin
      scenario_e scenario = scenario_e'(k);
      jpm_tb_coh_check check = scenario >= SC_ZERO_FILL ? run_zero_fill_scenario(model, scenario) :
          scenario >= SC_LEAVE_CLEAN ? run_leave_scenario(model, scenario) :
          scenario >= SC_FAILED_HOLDER ? run_poison_scenario(model, scenario) : run_scenario(model, scenario);
      bit ok;
      if (scenario == SC_CLEAN) ok = check.errors == 0 && check.stale_wbs[1] == 2 && check.snoop_data[0] == 1 &&
          check.grants[0] == 3 && check.grants[1] == 3;
      else if (scenario == SC_SHARER_DATA) ok = check.found[CK_ANSWER] == 1 && check.errors == 1 &&
          check.sharer_data[1] == 1;
      else if (scenario == SC_ZERO_FILL) ok = check.errors == 0 && check.zero_fills == 1;
      else if (scenario == SC_LEAVE_CLEAN) ok = check.errors == 0 && check.snoop_data[0] == 1;
      else if (wanted[k] == CK_KINDS) ok = check.errors == 0 && check.poisons_required == 1 && check.poisons_written +
          check.poisons_withdrawn == 1;
      else ok = check.found[wanted[k]] > 0;
      $display("coh self-test %s %s: %0d errors (%s)", scenario.name(), ok ? "ok" : "FAILED", check.errors,
               wanted[k] == CK_KINDS ? "none expected" : wanted[k].name());
      if (!ok) failures++;
    end
    return failures;
  endfunction

endpackage
