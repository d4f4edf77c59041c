// Shared state of the memory testbench

package mem_tb_pkg;

  import jpm_pkg::*;

  typedef struct {
    line_t data;
    ecc_t  check;
  } beat_t;

  // Read faults the memory model applies to a line
  typedef enum int {
    FAULT_NONE,
    FAULT_ONE,     // one device, random bytes
    FAULT_STUCK0,  // one device reads zeros
    FAULT_STUCK1,  // one device reads ones
    FAULT_TWO      // two devices, random bytes
  } fault_e;

  typedef struct {
    fault_e kind;
    int     device;
    int     second;
  } fault_t;

  // Stored lines, keyed by device line
  beat_t store[dline_t];

  // Faults and error responses per device line
  fault_t fault[dline_t];
  bit read_slverr[dline_t];
  bit write_slverr[dline_t];

  // What the memory returned for the last read of a line
  beat_t last_read[dline_t];
  bit last_read_error[dline_t];

  // Model settings
  int lat_min = 20;
  int lat_max = 120;
  int ready_pct = 80;

  // Channel counts for throughput
  longint r_beats[NUM_AXI];
  longint w_beats[NUM_AXI];

  function automatic dline_t dline_of(int port, logic [AXI_ADDR_W-1:0] addr);
    logic [DLINE_W-3:0] port_line = addr[DLINE_W+3:6];
    return {port_line[DLINE_W-3:2], 2'(port), port_line[1:0]};
  endfunction

  function automatic beat_t stored(dline_t dline);
    beat_t zero;
    zero.data  = '0;
    zero.check = '0;
    if (store.exists(dline)) return store[dline];
    return zero;
  endfunction

  function automatic logic [63:0] device_word(beat_t beat, int device);
    if (device < 8) return beat.data[device*64+:64];
    return beat.check[(device-8)*64+:64];
  endfunction

  function automatic void set_device(inout beat_t beat, input int device, input logic [63:0] value);
    if (device < 8) beat.data[device*64+:64] = value;
    else beat.check[(device-8)*64+:64] = value;
  endfunction

  // Apply a fault to a beat read from memory
  function automatic beat_t apply_fault(beat_t beat, fault_t item);
    beat_t out = beat;
    case (item.kind)
      FAULT_ONE:
      set_device(out, item.device, device_word(beat, item.device) ^ {$urandom, $urandom});
      FAULT_STUCK0: set_device(out, item.device, '0);
      FAULT_STUCK1: set_device(out, item.device, '1);
      FAULT_TWO: begin
        set_device(out, item.device, device_word(beat, item.device) ^ {$urandom, $urandom | 1});
        set_device(out, item.second, device_word(beat, item.second) ^ {$urandom | 1, $urandom});
      end
      default: ;
    endcase
    return out;
  endfunction

endpackage
