// Single and double bit errors in ring words of a frozen record, made while a
// stalled PPS packet holds the stream so that none of the record has started

task automatic test_snap_ecc();
  localparam int Pre = 32;
  localparam int Length = 64;
  waveform_t waves[$];
  logic [31:0] value;
  longint reference;
  longint first_sample;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();
  snap_capture_set(0, 3, 1'b1);
  snap_capture_set(1, 7, 1'b1);
  snap_capture_set(2, 11, 1'b1);
  snap_configure(SnapSingle, TapRaw, 16'h0, 1, Pre, Length);
  commit_and_wait();
  snap_arm();
  wait_sample(param("first"));

  // a PPS packet waits on the stalled sink, then the record is taken
  sink_never_ready();
  pps_pulse(8);
  wait_cycles(64);
  snap_force();
  // the FORCE acts on the first period at or after two edges past the write
  reference = (longint'(apb_last_cycle) + 2 + 3) / 4 - lock_sample;
  first_sample = reference - Pre - ((reference - Pre) % 2);
  wait_status(StatusSnapSending, 1'b1, 4 * (Length + 100));
  wait_cycles(64);

  // capture 0: one bit; capture 1: two bits; capture 2: one and two bits in
  // two words; capture 3 (disabled) and a word past the record: never read.
  // The first eight words of the record may be read as soon as it is ready,
  // so the upset of capture 0 lies further in.
  flip_ring_word(0, ring_word_of(0, first_sample, 20) % RingRegionWords, ring_flip_pattern(1));
  flip_ring_word(1, ring_word_of(1, first_sample, 10) % RingRegionWords, ring_flip_pattern(2));
  flip_ring_word(2, ring_word_of(2, first_sample, 0) % RingRegionWords, 39'h40_0000_0000);
  flip_ring_word(2, ring_word_of(2, first_sample, 62) % RingRegionWords, 39'h00_0001_0001);
  flip_ring_word(3, ring_word_of(3, first_sample, 20) % RingRegionWords, ring_flip_pattern(2));
  flip_ring_word(0, ring_word_of(0, first_sample, Length + 40) % RingRegionWords,
                 ring_flip_pattern(2));
  sink_always_ready();
  wait_waveforms(3, 20_000, "the record with upsets");
  wait_cycles(200);

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), 3);
  if (waves.size() == 3) begin
    expect_status_bits("capture 0", waves[0], WaveCorrected, WaveCorrected | WaveUncorrectable);
    expect_status_bits("capture 1", waves[1], WaveUncorrectable,
                       WaveCorrected | WaveUncorrectable);
    expect_status_bits("capture 2", waves[2], WaveCorrected | WaveUncorrectable,
                       WaveCorrected | WaveUncorrectable);
  end
  apb_read(SNAP_ERRORS, value);
  expect_count("SNAP_ERRORS.CORRECTED", value[15:0], 2);
  expect_count("SNAP_ERRORS.UNCORRECTABLE", value[31:16], 2);

  // a record after the upsets is clean
  snap_arm();
  wait_cycles(4 * (Pre + 20));
  snap_force();
  wait_waveforms(6, 20_000, "the record after the upsets");
  waveforms_of(waves);
  for (int index = 3; index < waves.size(); index++) begin
    expect_status_bits($sformatf("packet %0d", index), waves[index], 7'h0, 7'h7f);
  end
endtask
