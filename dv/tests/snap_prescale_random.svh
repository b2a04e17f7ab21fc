// Random prescale changes around armings, in rounds that the generator lays
// out (see its notes). A COMMIT that changes SNAP_PRESCALE is held on the
// bus, so every arming is placed from the real end of the COMMIT before it,
// and the COMMITs that an arming follows back to back are started from the
// length of such a COMMIT, measured once.

// words of a record's packet, one capture channel of LENGTH 64
localparam int RecordWords = 5 + 64 / 2;

task automatic test_snap_prescale_random();
  logic [31:0] value;
  longint unsigned held;
  longint unsigned setup;
  longint unsigned fill;
  longint unsigned handshake;
  longint key;
  int rounds;
  int kind;
  int arm;
  int between;
  int fills_inside;
  int opens_inside;

  rounds = int'(param("rounds"));
  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1050, 1100));
  end
  apb_write(QUAL, qual(3, 12));
  apb_write(FILTER, filter(0, 4, 16));
  commit_and_wait();
  start_acquisition();
  snap_capture_set(0, 1, 1'b1);
  snap_configure(SnapSingle, TapRaw, 16'h0246, 2, 16, 64);

  // edges from the setup to the end of a COMMIT that changes the prescale
  commit_checking_waits();
  held = apb_last_cycle - apb_setup_cycle;
  note($sformatf("a COMMIT of a new prescale ends %0d edges after its setup", held));

  fills_inside = 0;
  opens_inside = 0;
  for (int index = 0; index < rounds; index++) begin
    kind = int'(param($sformatf("kind_%0d", index)));
    arm = int'(param($sformatf("arm_%0d", index)));
    key = param($sformatf("key_%0d", index));
    between = int'(param($sformatf("between_%0d", index)));

    // mode and first prescale, committed and armed back to back
    wait_sample(param($sformatf("prep_%0d", index)) - 20);
    if (kind == 3) stop_acquisition();
    apb_write(SNAP_CTRL, snap_ctrl(int'(param($sformatf("mode_%0d", index))), TapRaw, 1'b0));
    apb_write(SNAP_PRESCALE, 32'(param($sformatf("before_%0d", index))));
    commit_checking_waits(4 * param($sformatf("prep_%0d", index)) + param(
                          $sformatf("prep_phase_%0d", index)));
    snap_arm();

    case (kind)
      0: begin
        // the open decided in `inside` is decided while the COMMIT is held
        apb_write(SNAP_PRESCALE, 32'(param($sformatf("after_%0d", index))));
        setup = 4 * param($sformatf("inside_%0d", index)) - 1 - param($sformatf("spread_%0d", index)) %
            held;
        commit_checking_waits(setup);
        if (param($sformatf("inside_open_%0d", index)) != 0 &&
            4 * param($sformatf("inside_%0d", index)) <= apb_last_cycle)
          opens_inside++;
        apb_write_done_at(CMD, SNAP_ARM, 4 * key - 1 + arm);
      end
      1: begin
        // One or two COMMITs and the arming back to back, to act in M(key) + arm.
        // Between two COMMITs goes the write of the second prescale.
        setup = 4 * key + arm - 5 - held;
        if (between != 0) begin
          setup -= held + 6;
          apb_write(SNAP_PRESCALE, 32'(between));
          commit_checking_waits(setup);
          apb_write(SNAP_PRESCALE, 32'(param($sformatf("after_%0d", index))));
          commit_checking_waits();
        end else begin
          apb_write(SNAP_PRESCALE, 32'(param($sformatf("after_%0d", index))));
          commit_checking_waits(setup);
        end
        snap_arm();
        note($sformatf("round %0d: SNAP_ARM back to back, acting at M(%0d) + %0d", index, key,
                       longint'(apb_last_cycle) + 1 - 4 * key));
      end
      3: begin
        // The record's only packet waits at the sink, and its last word is
        // accepted in M(key) + arm - 1, so that the unit rearms in M(key) + arm.
        wait_sample(param($sformatf("stall_%0d", index)));
        sink_never_ready();
        wait_sample(param($sformatf("commit_%0d", index)));
        apb_write(SNAP_PRESCALE, 32'(param($sformatf("after_%0d", index))));
        commit_checking_waits();
        handshake = 4 * key + arm - RecordWords;
        @(posedge clk);
        while (cycle < handshake - 2) @(posedge clk);
        if (!(tvalid && is_wave_packet(tdata)))
          fail($sformatf("round %0d: no waveform packet waits at the sink at edge %0d", index, cycle));
        #(ClockPeriod / 4);
        sink_always_ready();
        wait_cycles(RecordWords + 8);
        if (u_sink.received.size() == 0 ||
            u_sink.received[u_sink.received.size()-1].last_cycle != 4 * key + arm - 1) begin
          fail($sformatf("round %0d: the held packet did not end in edge %0d", index, 4 * key + arm - 1
               ));
        end
      end
      default: begin
        // an arming whose fill start falls in the access of the COMMIT after it
        apb_write(SNAP_PRESCALE, 32'(param($sformatf("after_%0d", index))));
        apb_write_done_at(CMD, SNAP_ARM, 4 * param($sformatf("early_%0d", index)) + param(
                          $sformatf("early_phase_%0d", index)));
        fill = 4 * (param($sformatf("early_%0d", index)) + 1);
        commit_checking_waits();
        if (apb_setup_cycle < fill && fill <= apb_last_cycle) fills_inside++;
        else
          fail($sformatf(
               "round %0d: fill start at edge %0d outside the COMMIT's access (setup %0d, end %0d)",
               index,
               fill,
               apb_setup_cycle,
               apb_last_cycle
               ));
        apb_write_done_at(CMD, SNAP_ARM, 4 * key - 1 + arm);
      end
    endcase

    wait_sample(param($sformatf("read_%0d", index)));
    apb_read(SNAP_CAPTURES, value);
    apb_read(SNAP_MISSED, value);
    apb_read(STATUS, value);
    if (kind == 3) start_acquisition();
  end

  note($sformatf("%0d fill starts and %0d opens decided inside a COMMIT's access", fills_inside,
                 opens_inside));
  if (opens_inside == 0) fail("no open was decided inside the access of a COMMIT");
  snap_abort();
endtask
