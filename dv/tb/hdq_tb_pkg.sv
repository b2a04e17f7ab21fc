// Testbench utilities shared by the drivers, monitors and tests
package hdq_tb_pkg;

  localparam int NumLanes = 4;
  localparam int NumSlots = 4;
  localparam int NumChannels = NumLanes * NumSlots;
  localparam int SampleBytes = 2;
  localparam int PeriodBits = NumChannels * SampleBytes * 8;

  // Burst ports as the specification lays them out. A gate netlist is compiled
  // without the RTL package, so the testbench keeps its own copy.
  typedef struct packed {
    logic       valid;
    logic [1:0] slot;
    logic       veto;
    logic [8:0] bin;
  } burst_report_t;

  typedef struct packed {
    logic                         live;
    burst_report_t [NumLanes-1:0] lane;
  } burst_feed_t;

  typedef struct packed {
    logic       valid;
    logic [7:0] number;
    logic [3:0] level;
    logic [1:0] range_index;
    logic [3:0] instances;
  } burst_trigger_t;

  // xorshift32, so that every simulator draws the same sequence for a seed
  function automatic int unsigned xorshift32(input int unsigned state);
    int unsigned next;
    next = state;
    next ^= next << 13;
    next ^= next >> 17;
    next ^= next << 5;
    return next;
  endfunction

  function automatic int unsigned seed_state(input int unsigned seed, input int unsigned salt);
    int unsigned state;
    state = (seed * 32'h9e37_79b9) ^ (salt * 32'h85eb_ca6b) ^ 32'h2545_f491;
    if (state == 0) state = 32'h1;
    repeat (4) state = xorshift32(state);
    return state;
  endfunction

  // key/value pairs written by the stimulus generator
  class params_t;
    longint values[string];

    function automatic bit load(input string path);
      int fd;
      string key;
      longint value;
      int count;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while (!$feof(
          fd
      )) begin
        count = $fscanf(fd, "%s %d\n", key, value);
        if (count == 2) values[key] = value;
        else if (count > 0) begin
          $fclose(fd);
          return 0;
        end else break;
      end
      $fclose(fd);
      return 1;
    endfunction

    function automatic bit exists(input string key);
      return values.exists(key);
    endfunction

    function automatic longint get_or(input string key, input longint fallback);
      if (values.exists(key)) return values[key];
      return fallback;
    endfunction
  endclass

  // APB4 requester. It is a class so that the transfer stays out of line,
  // because inlining it into every test procedure makes the C++ model of the
  // testbench too large to compile in reasonable time.
  class apb_master_t;
    virtual hdq_tb_apb_if vif;
    longint unsigned setup_cycle;
    longint unsigned done_cycle;

    function new(virtual hdq_tb_apb_if apb_vif);
      vif = apb_vif;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // The setup phase is driven at the next edge, and the transfer completes
    // at the first edge that samples PREADY high in the access phase.
    task transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                  input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                  output logic slverr);
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= prot;
      setup_cycle = vif.cycle + 1;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      rdata = vif.prdata;
      slverr = vif.pslverr;
      done_cycle = vif.cycle;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
    endtask
  endclass

endpackage
