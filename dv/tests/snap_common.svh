// Shared steps of the snapshot tests

// Bring the block up with acquisition on and the default thresholds.
task automatic snap_bring_up();
  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();
endtask

// The records seen on the stream, by sequence number, and the capture channels of each
function automatic int records_seen();
  waveform_t waves[$];
  int numbers[$];
  waveforms_of(waves);
  foreach (waves[index]) begin
    bit known;
    known = 0;
    foreach (numbers[seen]) if (numbers[seen] == waves[index].number) known = 1;
    if (!known) numbers.push_back(waves[index].number);
  end
  return numbers.size();
endfunction

// A record starts on an even ring count, so PRE used is PRE or PRE + 1.
function automatic bit odd_start(input waveform_t wave, input int pre);
  return wave.pre_used == pre + 1;
endfunction

task automatic expect_status_bits(input string what, input waveform_t wave,
                                  input logic [6:0] expected, input logic [6:0] care);
  if ((wave.status[6:0] & care) != (expected & care)) begin
    fail($sformatf("%s: status %02h, expected %02h under mask %02h", what, wave.status[6:0],
                   expected, care));
  end
endtask

localparam logic [6:0] WaveCorrected = 7'h01;
localparam logic [6:0] WaveUncorrectable = 7'h02;
localparam logic [6:0] WaveInvalid = 7'h04;
localparam logic [6:0] WaveTestPattern = 7'h08;
localparam logic [6:0] WaveRealign = 7'h10;
localparam logic [6:0] WaveSettings = 7'h20;
localparam logic [6:0] WaveTimeSet = 7'h40;
