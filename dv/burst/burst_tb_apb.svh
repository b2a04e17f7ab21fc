// APB4 requester of the burst testbench, included in the testbench scope

apb_master_t apb;
longint unsigned apb_setup_cycle;
longint unsigned apb_last_cycle;
// IRQ_MASK as the testbench last wrote it
logic [31:0] irq_mask_written = 0;
int apb_reads = 0;

function automatic void fail(input string message);
  $error("%s (test %s, seed %0d, cycle %0d)", message, test_name, seed, cycle);
  errors++;
endfunction

function automatic void note(input string message);
  $display("tb: cycle %0d: %s", cycle, message);
endfunction

// Checks that need no model: a read samples the registers in the first
// cycle of the access phase, so it sees the pulses up to that cycle.
function automatic void check_read(input addr_t addr, input logic [31:0] data,
                                   input longint unsigned sample);
  int unsigned seen;
  pulse_t last;
  seen = 0;
  foreach (pulses[index]) begin
    if (pulses[index].cycle >= last_reset_release && pulses[index].cycle <= sample) begin
      seen++;
      last = pulses[index];
    end
  end
  case (addr)
    TRIGGERS:
    if (data != seen) fail($sformatf("TRIGGERS reads %0d after %0d trigger pulses", data, seen));
    REC_INFO:
    if (seen > 0 && data != {12'd0, last.value.instances, 2'd0, last.value.range_index,
                             last.value.level, last.value.number}) begin
      fail($sformatf("REC_INFO reads %05h after a pulse with number %0d level %0d range %0d instances %h",
                     data, last.value.number, last.value.level, last.value.range_index,
                     last.value.instances));
    end
    IRQ_STATUS:
    if (irq_at_cycle[sample%IrqHistory] == sample &&
        irq_at[sample%IrqHistory] !== ((data & irq_mask_written) != 0)) begin
      fail($sformatf("irq %0d with IRQ_STATUS %0h and IRQ_MASK %0h", irq_at[sample%IrqHistory], data,
                     irq_mask_written));
    end
    ID: if (data != IdValue) fail($sformatf("ID reads %08h", data));
    VERSION: if (data != VersionValue) fail($sformatf("VERSION reads %08h", data));
    default: ;
  endcase
endfunction

task automatic apb_transfer(input bit write, input addr_t addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr,
                            input logic [2:0] prot = 3'b000);
  apb.transfer(write, addr, wdata, strb, prot, rdata, slverr);
  apb_setup_cycle = apb.setup_cycle;
  apb_last_cycle  = apb.done_cycle;
  // one wait state: PREADY rises in the second cycle of the access phase
  if (apb.done_cycle != apb.setup_cycle + 2) begin
    fail($sformatf("apb: transfer at %03h took %0d cycles from its setup phase", addr,
                   apb.done_cycle - apb.setup_cycle));
  end
  if ($isunknown(slverr) || (!write && !slverr && $isunknown(rdata))) begin
    fail($sformatf("apb: unknown PRDATA or PSLVERR at address %03h", addr));
  end
  if (write) begin
    if (!slverr && addr == IRQ_MASK && strb[0]) irq_mask_written = wdata & 32'h7;
    $fdisplay(inputs_log, "%0d APBW %03h %08h %1h %0d %0d", apb.done_cycle, addr, wdata, strb, slverr,
              apb.setup_cycle);
  end else begin
    apb_reads++;
    $fdisplay(inputs_log, "%0d APBR %03h %08h %0d %0d", apb.done_cycle, addr, rdata, slverr,
              apb.setup_cycle);
    if (!slverr) check_read(addr, rdata, apb.setup_cycle + 1);
  end
endtask

task automatic apb_write(input addr_t addr, input logic [31:0] data, input logic [3:0] strb = 4'hf);
  logic [31:0] unused;
  logic slverr;
  apb_transfer(1'b1, addr, data, strb, unused, slverr);
  if (slverr) fail($sformatf("apb: PSLVERR on write of %08h to %s", data, reg_name(addr)));
endtask

task automatic apb_read(input addr_t addr, output logic [31:0] data);
  logic slverr;
  apb_transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  if (slverr) fail($sformatf("apb: PSLVERR on read of %s", reg_name(addr)));
endtask

// for accesses that may be refused
task automatic apb_write_status(input addr_t addr, input logic [31:0] data, input logic [3:0] strb,
                                output logic slverr, input logic [2:0] prot = 3'b000);
  logic [31:0] unused;
  apb_transfer(1'b1, addr, data, strb, unused, slverr, prot);
endtask

task automatic apb_read_status(input addr_t addr, output logic [31:0] data, output logic slverr,
                               input logic [2:0] prot = 3'b000);
  apb_transfer(1'b0, addr, 32'h0, 4'h0, data, slverr, prot);
endtask

// Wait for edge c, so that a transfer started now completes at edge c + 4.
task automatic wait_edge(input longint unsigned edge_index);
  if (cycle > edge_index) begin
    fail($sformatf("wait_edge: edge %0d has already passed", edge_index));
    return;
  end
  while (cycle < edge_index) @(posedge clk);
endtask

// A write that completes in exactly the given cycle
task automatic apb_write_at(input longint unsigned done, input addr_t addr, input logic [31:0] data);
  wait_edge(done - 4);
  apb_write(addr, data);
  if (apb_last_cycle != done) begin
    fail($sformatf("write to %s completed at %0d, meant for %0d", reg_name(addr), apb_last_cycle,
                   done));
  end
endtask
