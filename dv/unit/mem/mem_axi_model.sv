// AXI4 memory model of one port

module mem_axi_model
  import jpm_pkg::*;
  import mem_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_awvalid,
    output logic                   o_awready,
    input  logic  [  AXI_ID_W-1:0] i_awid,
    input  logic  [AXI_ADDR_W-1:0] i_awaddr,
    input  logic  [           7:0] i_awlen,
    input  logic  [           2:0] i_awsize,
    input  logic                   i_wvalid,
    output logic                   o_wready,
    input  line_t                  i_wdata,
    input  logic  [          63:0] i_wstrb,
    input  logic                   i_wlast,
    input  ecc_t                   i_wuser,
    output logic                   o_bvalid,
    input  logic                   i_bready,
    output logic  [  AXI_ID_W-1:0] o_bid,
    output logic  [           1:0] o_bresp,
    input  logic                   i_arvalid,
    output logic                   o_arready,
    input  logic  [  AXI_ID_W-1:0] i_arid,
    input  logic  [AXI_ADDR_W-1:0] i_araddr,
    input  logic  [           7:0] i_arlen,
    input  logic  [           2:0] i_arsize,
    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic  [  AXI_ID_W-1:0] o_rid,
    output line_t                  o_rdata,
    output logic  [           1:0] o_rresp,
    output logic                   o_rlast,
    output ecc_t                   o_ruser
);

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    dline_t dline;
    longint due;
  } pending_t;

  pending_t reads[$];
  pending_t writes[$];
  pending_t aw_queue[$];
  beat_t w_queue[$];
  longint id_last_read[1<<AXI_ID_W];
  longint id_last_write[1<<AXI_ID_W];
  longint now = 0;
  int protocol_errors = 0;

  function automatic longint due_time(inout longint last);
    automatic longint due = now + longint'($urandom_range(lat_max, lat_min));
    if (due <= last) due = last + 1;
    last = due;
    return due;
  endfunction

  // Oldest pending entry of its ID that is due, chosen at random among IDs
  function automatic int pick(ref pending_t list[$]);
    int heads[$];
    bit seen[1<<AXI_ID_W];
    foreach (list[index]) begin
      if (!seen[list[index].id]) begin
        seen[list[index].id] = 1'b1;
        if (list[index].due <= now) heads.push_back(index);
      end
    end
    if (heads.size() == 0) return -1;
    return heads[$urandom_range(heads.size()-1, 0)];
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
      reads.delete();
      writes.delete();
      aw_queue.delete();
      w_queue.delete();
      foreach (id_last_read[id]) id_last_read[id] = 0;
      foreach (id_last_write[id]) id_last_write[id] = 0;
    end else begin
      now++;

      // Take addresses and data
      if (i_arvalid && o_arready) begin
        pending_t item;
        if (i_arlen != 0 || i_arsize != 3'd6) protocol_errors++;
        item.id = i_arid;
        item.dline = dline_of(PORT, i_araddr);
        item.due = due_time(id_last_read[i_arid]);
        reads.push_back(item);
      end
      if (i_awvalid && o_awready) begin
        pending_t item;
        if (i_awlen != 0 || i_awsize != 3'd6) protocol_errors++;
        item.id = i_awid;
        item.dline = dline_of(PORT, i_awaddr);
        aw_queue.push_back(item);
      end
      if (i_wvalid && o_wready) begin
        beat_t beat;
        if (i_wstrb != '1 || !i_wlast) protocol_errors++;
        beat.data  = i_wdata;
        beat.check = i_wuser;
        w_queue.push_back(beat);
        w_beats[PORT]++;
      end

      // Write when address and data have both arrived
      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        automatic pending_t item = aw_queue.pop_front();
        automatic beat_t beat = w_queue.pop_front();
        if (!(write_slverr.exists(item.dline) && write_slverr[item.dline])) begin
          store[item.dline] = beat;
        end
        item.due = due_time(id_last_write[item.id]);
        writes.push_back(item);
      end

      // Read data
      if (o_rvalid && i_rready) o_rvalid <= 1'b0;
      if (!o_rvalid || i_rready) begin
        automatic int index = pick(reads);
        if (index >= 0) begin
          automatic pending_t item = reads[index];
          automatic beat_t beat = stored(item.dline);
          automatic bit error = read_slverr.exists(item.dline) && read_slverr[item.dline];
          reads.delete(index);
          if (fault.exists(item.dline)) beat = apply_fault(beat, fault[item.dline]);
          last_read[item.dline] = beat;
          last_read_error[item.dline] = error;
          o_rvalid <= 1'b1;
          o_rid    <= item.id;
          o_rdata  <= beat.data;
          o_ruser  <= beat.check;
          o_rresp  <= error ? 2'b10 : 2'b00;
          o_rlast  <= 1'b1;
          r_beats[PORT]++;
        end
      end

      // Write responses
      if (o_bvalid && i_bready) o_bvalid <= 1'b0;
      if (!o_bvalid || i_bready) begin
        automatic int index = pick(writes);
        if (index >= 0) begin
          automatic pending_t item = writes[index];
          automatic bit error = write_slverr.exists(item.dline) && write_slverr[item.dline];
          writes.delete(index);
          o_bvalid <= 1'b1;
          o_bid    <= item.id;
          o_bresp  <= error ? 2'b10 : 2'b00;
        end
      end

      o_arready <= $urandom_range(99, 0) < ready_pct;
      o_awready <= $urandom_range(99, 0) < ready_pct;
      o_wready  <= $urandom_range(99, 0) < ready_pct;
    end
  end

  function automatic int outstanding();
    return reads.size() + writes.size() + aw_queue.size() + w_queue.size();
  endfunction

endmodule
