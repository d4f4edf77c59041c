// APB driver

module jpm_tb_apb (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  int timeout_cycles = 1000;
  longint accesses = 0;
  int last_wait = 0;
  bit busy = 0;
  time last_end = -1;
  bit rst_q = 1;

  initial begin
    o_psel = 0;
    o_penable = 0;
    o_pwrite = 0;
    o_paddr = 0;
    o_pwdata = 0;
  end

  // PREADY must stay low in reset and in the cycle it is released
  always @(posedge i_clk) begin
    if (!rst_q && i_pready) tb_top.fail("apb: PREADY high in reset or in the cycle after it");
    rst_q = i_rst_n;
  end

  // Run one transfer, setup then access until PREADY
  task automatic access(input bit write, input bit [11:0] addr, input bit [31:0] wdata, output bit [31:0] rdata,
                        output bit slverr);
    int waited = 0;
    bit ready = 0;
    while (busy) @(posedge i_clk);
    busy = 1;
    // Start a transfer that follows another in the same time step one cycle later. Verilator
    // keeps the earlier of two nonblocking writes that a suspended task makes in one step.
    if (last_end == $time) @(posedge i_clk);
    o_psel    <= 1;
    o_penable <= 0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= wdata;
    @(posedge i_clk);
    o_penable <= 1;

    // Sample the slave at the falling edge, where no simulator orders it against the rising one
    do begin
      @(negedge i_clk);
      ready  = i_pready;
      rdata  = i_prdata;
      slverr = i_pslverr;
      waited++;
      @(posedge i_clk);
    end while (!ready && waited < timeout_cycles);
    if (!ready) begin
      tb_top.fail($sformatf("apb: no PREADY for %0d cycles at address %h", timeout_cycles, addr));
      rdata  = '1;
      slverr = 1;
    end
    o_psel    <= 0;
    o_penable <= 0;
    last_wait = waited;
    last_end = $time;
    accesses++;
    busy = 0;
  endtask

  // Enter the access phase of a transfer and hold it there until end_held
  task automatic start_held(input bit write, input bit [11:0] addr, input bit [31:0] wdata);
    while (busy) @(posedge i_clk);
    busy = 1;
    if (last_end == $time) @(posedge i_clk);
    o_psel    <= 1;
    o_penable <= 0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= wdata;
    @(posedge i_clk);
    o_penable <= 1;
  endtask

  // Call at the rising edge that ends the cycle in which PREADY was high
  task automatic end_held();
    o_psel    <= 0;
    o_penable <= 0;
    last_end = $time;
    accesses++;
    busy = 0;
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    access(1, addr, data, unused, slverr);
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit slverr);
    access(0, addr, 0, data, slverr);
  endtask

endmodule
