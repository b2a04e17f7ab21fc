// Upsets of the copies of the block's triplicated settings, included in the testbench scope

localparam int ShadowSet = 0;
localparam int PendingSet = 1;
localparam int ActiveSet = 2;
localparam int CorrectionBound = 98;

string set_names[3] = '{"shadow", "pending", "active"};

// The word places 0x080 to 0x0FC that hold a setting, by index from 0x080
function automatic bit setting_word(input int word);
  return word inside {[0 : 9], [16 : 25]};
endfunction

// A nonblocking flip keeps the readers of the copies out of Verilator's active region. A
// blocking write from a test process has it evaluate them again at every edge and delay.
`define BURST_FLIP_BIT(STORE) STORE.copies[copy][bit_index] <= !STORE.copies[copy][bit_index];

`define BURST_FLIP(WORD) \
  case (settings_set) \
    ShadowSet: `BURST_FLIP_BIT(u_dut.u_ctrl.u_config.g_word[WORD].g_stored.u_shadow) \
    PendingSet: `BURST_FLIP_BIT(u_dut.u_ctrl.u_config.g_word[WORD].g_stored.u_pending) \
    default: `BURST_FLIP_BIT(u_dut.u_ctrl.u_config.g_word[WORD].g_stored.u_active) \
  endcase

// Flip one bit of one copy now, which the next edge names. A gate netlist keeps none of the RTL
// hierarchy, so a gate-level run stops here rather than pass without its upsets. Bulk upsets
// (bulk 1) come too close together for their corrections to be told apart.
function automatic void flip_copy_now(input int settings_set, input int word, input int copy,
                                      input int bit_index, input bit bulk = 1'b0);
`ifdef HDQ_GATE_LEVEL
  $fatal(1, "settings upsets need the RTL hierarchy, which a gate netlist does not have");
`else
  if (!setting_word(word)) begin
    fail($sformatf("upset of word place %0d, which holds no setting", word));
    return;
  end
  case (word)
    0: `BURST_FLIP(0)
    1: `BURST_FLIP(1)
    2: `BURST_FLIP(2)
    3: `BURST_FLIP(3)
    4: `BURST_FLIP(4)
    5: `BURST_FLIP(5)
    6: `BURST_FLIP(6)
    7: `BURST_FLIP(7)
    8: `BURST_FLIP(8)
    9: `BURST_FLIP(9)
    16: `BURST_FLIP(16)
    17: `BURST_FLIP(17)
    18: `BURST_FLIP(18)
    19: `BURST_FLIP(19)
    20: `BURST_FLIP(20)
    21: `BURST_FLIP(21)
    22: `BURST_FLIP(22)
    23: `BURST_FLIP(23)
    24: `BURST_FLIP(24)
    25: `BURST_FLIP(25)
    default: ;
  endcase
`endif
  $fdisplay(inputs_log, "%0d UPSET %0d %0d %0d %0d %0d", cycle, settings_set, word, copy, bit_index, bulk);
endfunction

`undef BURST_FLIP
`undef BURST_FLIP_BIT

// Flip one bit of one copy half a cycle before an edge, as an upset of its flop.
task automatic flip_config_copy(input int settings_set, input int word, input int copy, input int bit_index);
  @(negedge clk);
  flip_copy_now(settings_set, word, copy, bit_index);
  note($sformatf("upset of copy %0d bit %0d of the %s word at %03h", copy, bit_index, set_names[settings_set],
                 12'h080 + 4 * word));
endtask

// Wait up to limit cycles for irq, which only CONFIG_UPSET drives in these tests, and clear it.
task automatic wait_correction(input longint limit, output bit seen, output longint unsigned seen_at);
  longint unsigned start;
  start = cycle;
  seen = 1'b0;
  seen_at = 0;
  while (cycle - start < limit) begin
    @(posedge clk);
    #0;
    if (irq === 1'b1) begin
      seen = 1'b1;
      seen_at = cycle;
      break;
    end
  end
  if (seen) apb_write(IRQ_STATUS, IrqConfigUpset);
endtask
