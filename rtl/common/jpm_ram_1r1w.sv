// Two-port RAM wrapper, one read and one write port

module jpm_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    parameter  bit HOLD   = 1'b1,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef JPM_MACROS

  // Arrays over 4,096 bits are built from ASAP7 fakeregfile_128x64 macros. The read
  // data is held in flops after the read cycle, because the macro output is not
  // specified while no read is made.
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_ADDR_W = 7;
  localparam int MACRO_W = 64;
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH > 4096) begin : g_macro
    // The last column is padded past WIDTH and its top bits are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][COLUMNS*MACRO_W-1:0] row_data;
    logic [COLUMNS*MACRO_W-1:0] read_word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [COLUMNS*MACRO_W-1:0] write_data;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_r;
    logic read_r;
    logic [WIDTH-1:0] hold_r;

    assign write_data = (COLUMNS * MACRO_W)'(i_wdata);
    assign write_row  = ROW_W'(32'(i_waddr) / MACRO_DEPTH);
    assign read_row   = ROW_W'(32'(i_raddr) / MACRO_DEPTH);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (i_re && read_row == ROW_W'(row)),
            .raddr_in (MACRO_ADDR_W'(i_raddr)),
            .rdata_out(row_data[row][column*MACRO_W+:MACRO_W]),
            .wclk     (i_clk),
            .wen_in   (i_we && write_row == ROW_W'(row)),
            .waddr_in (MACRO_ADDR_W'(i_waddr)),
            .wdata_in (write_data[column*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end

    // Hold the last word read
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      if (i_re) begin
        read_row_r <= read_row;
      end
      if (HOLD) begin
        hold_r <= o_rdata;
      end
    end

    assign read_word = 32'(read_row_r) < ROWS ? row_data[read_row_r] : '0;
    assign o_rdata   = read_r || !HOLD ? WIDTH'(read_word) : hold_r;
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= 32'(i_raddr) < DEPTH ? mem_r[i_raddr] : '0;
      end
    end

    assign o_rdata = rdata_r;
  end

`else

  // Simulation model. Testbenches corrupt words through flip_next_read and flip_word
  // only, which hand their pattern to the write process, so mem_r keeps a single driver.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic read_r;
  logic [WIDTH-1:0] read_mask;
  logic model_read;
  logic model_write;
  logic [ADDR_W-1:0] model_read_address;
  logic [ADDR_W-1:0] model_write_address;

  assign model_read = i_re;
  assign model_write = i_we;
  assign model_read_address = i_raddr;
  assign model_write_address = i_waddr;

`ifndef SYNTHESIS
  // Name the include from the repository root under Verilator, which searches the
  // working folder and not the folder of this file as the other tools do
`ifdef VERILATOR
  `include "rtl/common/jpm_ram_flip.svh"
`else
  `include "jpm_ram_flip.svh"
`endif
`else
  assign read_mask = '0;

  always_ff @(posedge i_clk) begin
    if (model_write) begin
      mem_r[model_write_address] <= i_wdata;
    end
  end
`endif

  // Read port, old data on a same-address write
  always_ff @(posedge i_clk) begin
    read_r <= model_read;
    if (model_read) begin
      rdata_r <= 32'(model_read_address) < DEPTH ? mem_r[model_read_address] ^ read_mask : '0;
    end
  end

  // Without HOLD the word is unknown after its read cycle, as from the macro
  assign o_rdata = read_r || HOLD ? rdata_r : 'x;

`endif

  // Assertions
  a_waddr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));
  a_raddr_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> int'(i_waddr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> int'(i_raddr) < DEPTH);

endmodule
