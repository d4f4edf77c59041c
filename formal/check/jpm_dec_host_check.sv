// Translation ownership of one host

module jpm_dec_host_check
  import jpm_pkg::*;
#(
    parameter  int EXTENT_LOG2 = 28,
    parameter  int EXTENTS     = EXT_NUM,
    parameter  int HOST        = 0,
    parameter  bit FORMAL      = 0,
    localparam int LINE_OFF_W  = EXTENT_LOG2 - 6,
    localparam int INDEX_W     = $clog2(EXTENTS),
    localparam int GROUP_W     = ext_group_w(EXTENTS),
    localparam int GROUPS      = EXTENTS >> GROUP_W,
    localparam int OWNER_KEY_W = 3 + HOST_W + EXT_IDX_W,
    localparam int ENTRY_W     = EXT_IDX_W + 2,
    localparam int WORD_W      = ENTRY_W + secded_check_w(ENTRY_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input owner_t   [EXTENTS-1:0] i_owner,
    input shx_entry_t [SHX_ENTRIES-1:0] i_shx,
    input logic                   out_push,
    // Only the address, the operation, the line and the error flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_req_t               out_data,
    input ing_req_t               s2_req_r,
    input ext_cmd_t               i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // The command port and the pipeline, tied to the owner table
    input logic                          i_cmd_req,
    input logic                          init_done_r,
    input logic [                   2:0] cmd_state_r,
    input logic                          cmd_ok_r,
    input logic                          cmd_write_r,
    input logic                          s1_valid_r,
    input logic                          s2_valid_r,
    input logic                          fix_pending_r,
    input logic [                   2:0] out_count,
    input logic [GROUPS*OWNER_KEY_W-1:0] s2_cand,

    // The table, its port and the entries read, tied to the owner table
    input logic     [ WORD_W-1:0] table_word  [EXTENTS],
    input logic                   ram_en,
    input logic                   ram_we,
    input ext_idx_t               ram_addr,
    input logic     [ WORD_W-1:0] ram_rdata,
    input logic     [ WORD_W-1:0] ram_wword,
    input ext_idx_t               init_index_r,
    input logic                   s1_lookup_r,
    // Only the address of a request is read
    /* verilator lint_off UNUSEDSIGNAL */
    input ing_req_t               s1_req_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input ext_idx_t               s1_index_r,
    input logic                   s1_range_r,
    input logic                   s2_lookup_r,
    input ext_idx_t               s2_index_r,
    input logic                   s2_range_r,
    input logic     [ENTRY_W-1:0] s2_entry,
    input logic                   s2_ded_r,

    // The membership found for the entry in stage 2
    input logic     s2_hit_r,
    input shx_idx_t s2_shx_r,
    input ext_idx_t s2_shx_dev_r,
    input logic     s2_shx_rw_r,
    input logic     s2_shx_leaving_r,
    input logic     [ENTRY_W-1:0] cmd_entry
);

  logic good;
  ext_idx_t index;
  logic [DLINE_W-LINE_OFF_W-1:0] device;
  owner_t owner;
  shx_entry_t shared_entry;
  logic private_ok;
  logic shared_ok;
  logic translate_ok;

  // Split the host address and the device line of a good request
  assign good = out_push && !out_data.drain && out_data.err == DE_NONE;
  assign index = s2_req_r.addr[LINE_OFF_W+:EXT_IDX_W];
  assign device = out_data.dline[DLINE_W-1:LINE_OFF_W];
  assign owner = i_owner[device[INDEX_W-1:0]];
  assign shared_entry = i_shx[out_data.shx];

  // Check the owner, the index, the rights and the line offset. A private extent
  // sees RD_OWN as RD_REQ and WB as WR_FULL, and a member passes by the rights table.
  assign private_ok = owner.state == XS_OWNED && owner.host == HOST_W'(HOST) &&
      owner.index == index && out_data.shx == '0 &&
      (out_data.op == REQ_RD || owner.rw) && !(out_data.op inside {REQ_RD_OWN, REQ_WB});
  assign shared_ok = owner.state == XS_SHARED && owner.index == ext_idx_t'(out_data.shx) &&
      shared_entry.valid && shared_entry.dev == ext_idx_t'(device) &&
      shared_entry.member[HOST] && shared_entry.index[HOST] == index &&
      (out_data.op == REQ_RD || shared_entry.rw[HOST]) &&
      (!shared_entry.leaving[HOST] || out_data.op == REQ_WB) && out_data.op == s2_req_r.op;
  assign translate_ok = !good ||
      (s2_req_r.addr[HADDR_W-1:LINE_OFF_W+INDEX_W] == '0 &&
       32'(device) < EXTENTS &&
       (out_data.shared ? shared_ok : private_ok) &&
       out_data.dline[LINE_OFF_W-1:0] == s2_req_r.addr[LINE_OFF_W-1:0]);

  a_translate_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) translate_ok);

  // Lemmas that tie a MAP or UNMAP in flight to the owner table. The owner stage is read
  // in HC_READ, and the states a command accepts are left only by commands.
  localparam logic [2:0] HC_IDLE = 3'd0;
  localparam logic [2:0] HC_DRAIN = 3'd1;
  localparam logic [2:0] HC_READ = 3'd2;
  localparam logic [2:0] HC_CHECK = 3'd3;
  localparam logic [2:0] HC_APPLY = 3'd4;
  localparam logic [2:0] HC_DONE = 3'd5;
  localparam int OUT_DEPTH = 4;

  logic [OWNER_KEY_W-1:0] cand;
  logic [OWNER_KEY_W-1:0] cmd_owner_key;
  // The rights bit of the owner is not compared
  /* verilator lint_off UNUSEDSIGNAL */
  owner_t cmd_owner;
  /* verilator lint_on UNUSEDSIGNAL */
  logic command_ok;
  logic drained_ok;
  logic check_ok;
  logic apply_ok;

  assign cand = s2_cand[OWNER_KEY_W*i_cmd.dev[INDEX_W-1:GROUP_W]+:OWNER_KEY_W];
  assign cmd_owner = i_owner[i_cmd.dev[INDEX_W-1:0]];
  assign cmd_owner_key = {cmd_owner.state, cmd_owner.host, cmd_owner.index};

  assign command_ok = cmd_state_r <= HC_DONE &&
      (!(cmd_state_r inside {HC_DRAIN, HC_READ, HC_CHECK, HC_APPLY}) || i_cmd_req) &&
      (cmd_state_r != HC_DONE || !i_cmd_req);
  assign drained_ok = !(cmd_state_r inside {HC_READ, HC_CHECK, HC_APPLY, HC_DONE}) ||
      (!s1_valid_r && !s2_valid_r && !fix_pending_r &&
       (cmd_state_r == HC_DONE || 32'(out_count) < OUT_DEPTH));
  assign check_ok = cmd_state_r != HC_CHECK ||
      !(cand[OWNER_KEY_W-1-:3] inside {XS_CLEAN, XS_OWNED, XS_SHARED}) || cand == cmd_owner_key;
  assign apply_ok = cmd_state_r != HC_APPLY || ((!cmd_write_r || cmd_ok_r) &&
      (!cmd_ok_r || i_cmd.op != XC_MAP || cmd_owner.state == XS_CLEAN ||
       (i_cmd.shared && cmd_owner.state == XS_SHARED &&
        !i_shx[cmd_owner.index[SHX_IDX_W-1:0]].member[HOST])) &&
      (!cmd_ok_r || i_cmd.op != XC_UNMAP || (cmd_owner.state == XS_OWNED &&
       cmd_owner.host == i_cmd.host && cmd_owner.index == i_cmd.index) ||
       (cmd_owner.state == XS_SHARED && !cmd_write_r &&
        i_shx[cmd_owner.index[SHX_IDX_W-1:0]].member[HOST] &&
        i_shx[cmd_owner.index[SHX_IDX_W-1:0]].index[HOST] == i_cmd.index &&
        !i_shx[cmd_owner.index[SHX_IDX_W-1:0]].leaving[HOST])));

  // Tie every table word to the owner table. A valid entry maps a device extent that this
  // host owns at the entry's index with the same rights, and every word holds its check
  // bits. The proof checks every word in every cycle. Simulation checks one word a cycle
  // in turn, because all 2048 at once slowed the dec tests twentyfold. The testbench
  // writes table words itself to inject errors, so in simulation these lemmas stop at the
  // first word that the unit did not write.
  logic table_ok;
  logic table_forced;
  logic lemmas_on;

  function automatic logic word_fits(input logic [INDEX_W-1:0] entry, input logic [WORD_W-1:0] word,
                                     input logic [WORD_W-ENTRY_W-1:0] check,
                                     input owner_t owner_of, input shx_entry_t shared_of);
    return (!init_done_r && ext_idx_t'(entry) >= init_index_r) ||
        (word[WORD_W-1:ENTRY_W] == check && (!word[ENTRY_W-1] ||
        (32'(word[EXT_IDX_W-1:0]) < EXTENTS && owner_of.state == XS_OWNED &&
         owner_of.host == HOST_W'(HOST) && owner_of.index == ext_idx_t'(entry) &&
         owner_of.rw == word[ENTRY_W-2]) ||
        (32'(word[EXT_IDX_W-1:0]) < EXTENTS && owner_of.state == XS_SHARED &&
         shared_of.valid && shared_of.member[HOST] &&
         shared_of.index[HOST] == ext_idx_t'(entry) && shared_of.rw[HOST] == word[ENTRY_W-2])));
  endfunction

  if (FORMAL) begin : g_every_word
    logic [EXTENTS-1:0] word_ok;

    for (genvar entry = 0; entry < EXTENTS; entry++) begin : g_word
      logic [WORD_W-ENTRY_W-1:0] check;

      jpm_secded_enc #(
          .DATA_W(ENTRY_W)
      ) u_enc (
          .i_data (table_word[entry][ENTRY_W-1:0]),
          .o_check(check)
      );

      assign word_ok[entry] = word_fits(
          INDEX_W'(entry), table_word[entry], check, i_owner[table_word[entry][INDEX_W-1:0]],
          i_shx[i_owner[table_word[entry][INDEX_W-1:0]].index[SHX_IDX_W-1:0]]
      );
    end

    assign table_ok = &word_ok;
    assign table_forced = 1'b0;
  end else begin : g_scan
    logic [INDEX_W-1:0] scan_r;
    logic [WORD_W-ENTRY_W-1:0] check;
    logic [WORD_W-1:0] shadow_r[EXTENTS];
    logic forced_r;
    logic differs;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) scan_r <= '0;
      else scan_r <= scan_r + 1'b1;
    end

    jpm_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_enc (
        .i_data (table_word[scan_r][ENTRY_W-1:0]),
        .o_check(check)
    );

    assign table_ok = word_fits(
        scan_r, table_word[scan_r], check, i_owner[table_word[scan_r][INDEX_W-1:0]],
        i_shx[i_owner[table_word[scan_r][INDEX_W-1:0]].index[SHX_IDX_W-1:0]]
    );

    // Keep what the unit wrote, and compare the words scanned and read with it
    always_ff @(posedge i_clk) begin
      if (ram_en && ram_we) shadow_r[ram_addr[INDEX_W-1:0]] <= ram_wword;
    end

    function automatic logic word_differs(input logic [INDEX_W-1:0] entry);
      return (init_done_r || ext_idx_t'(entry) < init_index_r) &&
          table_word[entry] !== shadow_r[entry];
    endfunction

    assign differs = word_differs(
        scan_r
    ) || word_differs(
        s1_index_r[INDEX_W-1:0]
    ) || word_differs(
        s2_index_r[INDEX_W-1:0]
    ) || word_differs(
        i_cmd.index[INDEX_W-1:0]
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) forced_r <= 1'b0;
      else if (differs) forced_r <= 1'b1;
    end

    assign table_forced = forced_r || differs;
  end

  assign lemmas_on = !table_forced;

  // Tie the entries read and the requests in flight to the table
  logic [ENTRY_W-1:0] s2_word_data;
  /* verilator lint_off UNUSEDSIGNAL */
  owner_t s2_owner_now;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OWNER_KEY_W-1:0] s2_cand_key;
  logic read_ok;
  logic stage_ok;
  logic entry_ok;
  logic cmd_word_ok;

  assign s2_word_data = table_word[s2_index_r[INDEX_W-1:0]][ENTRY_W-1:0];
  assign s2_owner_now = i_owner[s2_entry[INDEX_W-1:0]];
  assign s2_cand_key = s2_cand[OWNER_KEY_W*s2_entry[INDEX_W-1:GROUP_W]+:OWNER_KEY_W];

  assign read_ok = (!s1_valid_r || ram_rdata == table_word[s1_index_r[INDEX_W-1:0]]) &&
      (cmd_state_r != HC_CHECK || ram_rdata == table_word[i_cmd.index[INDEX_W-1:0]]);
  assign stage_ok = (!s1_lookup_r || (s1_valid_r &&
      s1_index_r == s1_req_r.addr[LINE_OFF_W+:EXT_IDX_W] &&
      s1_range_r == |s1_req_r.addr[HADDR_W-1:LINE_OFF_W+INDEX_W])) &&
      (!s2_lookup_r || (s2_valid_r && s2_index_r == s2_req_r.addr[LINE_OFF_W+:EXT_IDX_W] &&
      s2_range_r == |s2_req_r.addr[HADDR_W-1:LINE_OFF_W+INDEX_W]));
  assign entry_ok = !s2_valid_r || (!s2_ded_r && s2_entry == s2_word_data &&
      (!s2_entry[ENTRY_W-1] ||
       s2_cand_key == {s2_owner_now.state, s2_owner_now.host, s2_owner_now.index}));
  assign cmd_word_ok = cmd_state_r != HC_APPLY || !cmd_write_r ||
      (i_cmd.op == XC_MAP && cmd_entry == {1'b1, i_cmd.rw, i_cmd.dev}) ||
      (i_cmd.op == XC_UNMAP && cmd_entry == '0);

  // An UNMAP that is done removes the entry that maps its extent
  logic unmap_word_ok;
  logic [ENTRY_W-1:0] cmd_word_data;

  assign cmd_word_data = table_word[i_cmd.index[INDEX_W-1:0]][ENTRY_W-1:0];
  assign unmap_word_ok = cmd_state_r != HC_APPLY || !cmd_ok_r || i_cmd.op != XC_UNMAP ||
      !cmd_word_data[ENTRY_W-1] || cmd_word_data[EXT_IDX_W-1:0] != i_cmd.dev || cmd_write_r ||
      i_owner[i_cmd.dev[INDEX_W-1:0]].state == XS_SHARED;

  // Tie the membership found in stage 2 to the shared-extent table, which changes only
  // while the pipeline is empty
  logic member_ok;
  shx_entry_t stage_entry;

  assign stage_entry = i_shx[s2_shx_r];
  assign member_ok = !s2_valid_r || !s2_hit_r || (stage_entry.valid && stage_entry.member[HOST] &&
      stage_entry.index[HOST] == s2_index_r && stage_entry.dev == s2_shx_dev_r &&
      stage_entry.rw[HOST] == s2_shx_rw_r && stage_entry.leaving[HOST] == s2_shx_leaving_r);

  // Give every membership of this host a valid table word that maps the shared extent
  // with its rights, which with l_table leaves a host at most one place per index.
  // Simulation checks the words as the unit wrote them, because the testbench flips bits.
  logic [SHX_ENTRIES-1:0] member_word_ok;

  function automatic logic member_fits(input shx_entry_t shared_of, input logic [WORD_W-1:0] word);
    return !shared_of.valid || !shared_of.member[HOST] ||
        (32'(shared_of.index[HOST]) < EXTENTS && word[ENTRY_W-1] &&
         word[EXT_IDX_W-1:0] == shared_of.dev && word[ENTRY_W-2] == shared_of.rw[HOST]);
  endfunction

  for (genvar entry = 0; entry < SHX_ENTRIES; entry++) begin : g_member_word
    if (FORMAL) begin : g_table
      assign member_word_ok[entry] = member_fits(
          i_shx[entry], table_word[i_shx[entry].index[HOST][INDEX_W-1:0]]
      );
    end else begin : g_shadow
      assign member_word_ok[entry] = member_fits(
          i_shx[entry], g_scan.shadow_r[i_shx[entry].index[HOST][INDEX_W-1:0]]
      );
    end
  end

  l_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) member_ok);
  l_member_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &member_word_ok);
  l_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lemmas_on || table_ok);
  l_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lemmas_on || read_ok);
  l_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_ok);
  l_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lemmas_on || entry_ok);
  l_cmd_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_word_ok);
  l_unmap_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lemmas_on || unmap_word_ok);

  // Keep the pipeline and the command port idle until the table is invalidated
  logic init_ok;

  assign init_ok = init_done_r || (!i_cmd_req && cmd_state_r == HC_IDLE && !s1_valid_r &&
      !s2_valid_r && !fix_pending_r && out_count == '0);

  l_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_ok);
  l_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) command_ok);
  l_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drained_ok);
  l_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_ok);
  l_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply_ok);

  // Show that a good request is reached. Commands run one at a time, so only the
  // first host is covered, because a bounded cover cannot map all four.
  if (HOST == 0) begin : g_cover
    c_translate :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) good);
    c_translate_shared :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) good && out_data.shared);
  end

endmodule
