// Single-port RAM wrapper

module jpm_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    parameter  bit HOLD   = 1'b1,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef JPM_MACROS

  // Arrays over 4,096 bits are built from the ASAP7 single-port fakeram7 macros, the
  // shallowest that holds DEPTH words. The read data is held in flops after the read
  // cycle, because the macro output is not specified while no read is made.
  localparam int MACRO_DEPTH = DEPTH <= 64 ? 64 : DEPTH <= 128 ? 128 : DEPTH <= 256 ? 256 : 2048;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACRO_W = MACRO_DEPTH == 128 ? 64 : MACRO_DEPTH == 2048 ? 39 : 256;
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;

  if (DEPTH > 2048) begin : g_too_deep
    $error("jpm_ram_1rw: no macro holds %0d words", DEPTH);
  end

  if (DEPTH * WIDTH > 4096) begin : g_macro
    // The last column is padded past WIDTH and its top bits are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLUMNS*MACRO_W-1:0] read_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [COLUMNS*MACRO_W-1:0] write_data;
    logic [MACRO_ADDR_W-1:0] address;
    logic read_r;
    logic [WIDTH-1:0] hold_r;

    assign write_data = (COLUMNS * MACRO_W)'(i_wdata);
    assign address = MACRO_ADDR_W'(i_addr);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(address),
            .wd_in  (write_data[column*MACRO_W+:MACRO_W]),
            .rd_out (read_data[column*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(address),
            .wd_in  (write_data[column*MACRO_W+:MACRO_W]),
            .rd_out (read_data[column*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_DEPTH == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(address),
            .wd_in  (write_data[column*MACRO_W+:MACRO_W]),
            .rd_out (read_data[column*MACRO_W+:MACRO_W])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(address),
            .wd_in  (write_data[column*MACRO_W+:MACRO_W]),
            .rd_out (read_data[column*MACRO_W+:MACRO_W])
        );
      end
    end

    // Hold the last word read
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (HOLD) begin
        hold_r <= o_rdata;
      end
    end

    assign o_rdata = read_r || !HOLD ? WIDTH'(read_data) : hold_r;
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= 32'(i_addr) < DEPTH ? mem_r[i_addr] : '0;
        end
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

  assign model_read = i_en && !i_we;
  assign model_write = i_en && i_we;
  assign model_read_address = i_addr;
  assign model_write_address = i_addr;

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

  // Read when the port does not write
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
  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH);

endmodule
