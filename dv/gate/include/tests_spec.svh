// Specification tests on the netlist

// Refuse every specification test by name. They flip bits inside RAM models
// reached through the RTL hierarchy, which the netlist does not keep.
task automatic run_spec_test(string name, output bit handled);
  handled = name.substr(0, 4) == "spec_";
  if (handled) begin
    fail($sformatf("%s reaches into the RTL hierarchy and does not run on the netlist", name));
  end
endtask
