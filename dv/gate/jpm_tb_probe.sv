// Occupancy probe on the netlist

module jpm_tb_probe;

  // Refuse a print, because the counters it reads are not named in the netlist
  function automatic void print_all();
    $error("probe: the netlist does not name the counters of the occupancy print");
  endfunction

  function automatic void set_interval(int cycles);
    if (cycles > 0) begin
      $error("probe: the netlist does not name the counters of the occupancy print");
    end
  endfunction

endmodule
