// Stream and counter checks, included in the testbench scope

longint unsigned last_reset_release;

// software's copy of the shadow, committed and previously committed sets
logic [31:0] shadow_regs[int unsigned];
logic [31:0] committed_regs[int unsigned];
logic [31:0] previous_regs[int unsigned];

// state of the stream checks since the last reset
longint unsigned stream_sent[NumChannels];
longint unsigned stream_packets_checked;
longint unsigned last_event_time[NumChannels];
bit seen_event[NumChannels];
logic [23:0] current_stime;
longint unsigned event_packets;
longint unsigned time_packets;
longint unsigned eng_packets;
longint unsigned eng_sequence;
longint unsigned spec_packets;
longint unsigned wave_packets;
int last_spec_channel;
int last_wave_capture;
int last_wave_sequence;
int last_spec_sequence;

function automatic logic [31:0] shadow_value(input addr_t addr);
  if (shadow_regs.exists(addr)) return shadow_regs[addr];
  return reset_value(addr);
endfunction

function automatic logic [31:0] committed_value(input addr_t addr);
  if (committed_regs.exists(addr)) return committed_regs[addr];
  return reset_value(addr);
endfunction

function automatic logic [31:0] previous_value(input addr_t addr);
  if (previous_regs.exists(addr)) return previous_regs[addr];
  return committed_value(addr);
endfunction

// A COMMIT moves the shadow set into the committed one and keeps the set
// before it, because a channel in mid-pulse still runs on the old one.
function automatic void track_write(input addr_t addr, input logic [31:0] data,
                                    input logic [3:0] strb);
  logic [31:0] merged;
  if (addr == COMMIT && data[0]) begin
    foreach (shadow_regs[key]) begin
      previous_regs[key]  = committed_value(addr_t'(key));
      committed_regs[key] = shadow_regs[key];
    end
  end else if (is_shadowed(addr)) begin
    merged = shadow_value(addr);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strb[byte_index]) merged[8*byte_index+:8] = data[8*byte_index+:8];
    end
    shadow_regs[addr] = merged;
  end
endfunction

function automatic void forget_configuration();
  shadow_regs.delete();
  committed_regs.delete();
  previous_regs.delete();
endfunction

initial begin
  last_reset_release = 0;
  stream_packets_checked = 0;
  event_packets = 0;
  time_packets = 0;
  eng_packets = 0;
  eng_sequence = 0;
  spec_packets = 0;
  wave_packets = 0;
  last_spec_channel = -1;
  last_spec_sequence = -1;
  last_wave_capture = -1;
  last_wave_sequence = -1;
end

function automatic void reset_stream_state();
  foreach (stream_sent[channel]) begin
    stream_sent[channel] = 0;
    seen_event[channel] = 0;
    last_event_time[channel] = 0;
  end
  current_stime = '0;
  eng_sequence = 0;
  last_spec_channel = -1;
  last_spec_sequence = -1;
  last_wave_capture = -1;
  last_wave_sequence = -1;
endfunction

function automatic bit any_pair_enabled();
  for (int index = 0; index < NumPairs; index++) begin
    if (committed_value(PAIR(index)) [8] || previous_value(PAIR(index)) [8]) return 1;
  end
  return 0;
endfunction

// event packets

function automatic void check_event(input longint unsigned last_cycle, input logic [31:0] header,
                                    input logic [31:0] body);
  int channel;
  logic [1:0] event_class;
  longint unsigned full_time;
  logic [23:0] stime;
  int unsigned duration;
  bit rule_met;
  logic [15:0] cpd_mask;
  string where;

  channel = event_channel(header);
  event_class = event_class_of(header);
  duration = event_duration(header);
  stream_sent[channel]++;
  where = $sformatf("channel %0d event %08h %08h ending at cycle %0d", channel, header, body,
                    last_cycle);

  // time never goes back within a channel
  stime = current_stime - 24'((current_stime[3:0] - event_stime_lsb(body)) & 4'hf);
  full_time = {16'h0, stime, event_ptime(body)} * 16 + event_fraction(body);
  if (seen_event[channel] && full_time < last_event_time[channel]) begin
    fail($sformatf(
         "%s: time went back from %0d to %0d sixteenths", where, last_event_time[channel], full_time
         ));
  end
  seen_event[channel] = 1;
  last_event_time[channel] = full_time;

  // Table 1, against the settings before or after the last commit
  rule_met = 0;
  for (int set = 0; set < 2; set++) begin
    logic [31:0] normal_deadtime;
    logic [31:0] sat_holdoff;
    normal_deadtime = (set != 0) ? previous_value(NORMAL_DEADTIME) :
        committed_value(NORMAL_DEADTIME);
    sat_holdoff = (set != 0) ? previous_value(SAT_HOLDOFF) : committed_value(SAT_HOLDOFF);
    case (event_class)
      CLASS_NORMAL: rule_met |= !event_payload(header) [16];
      CLASS_ULTRAWIDE: rule_met |= duration >= duration_field(normal_deadtime[15:0]);
      CLASS_SATURATED:
      rule_met |= event_forced(header) || duration >= duration_field(sat_holdoff[15:0]);
      default: ;
    endcase
  end
  if (!rule_met) fail($sformatf("%s: class %0d breaks its Table 1 rule", where, event_class));

  // flags that need a feature switched on
  if (event_no_cfd(header) && event_fraction(body) != 0) begin
    fail($sformatf("%s: NO_CFD with a fraction", where));
  end
  if ((event_paired(header) || event_gain_low(header)) && !any_pair_enabled()) begin
    fail($sformatf("%s: PAIRED or GAIN_LOW set with no pair enabled", where));
  end
  cpd_mask = 16'(committed_value(CPD_MASK) | previous_value(CPD_MASK));
  if (event_veto(header) && (cpd_mask == 0 || cpd_mask[channel])) begin
    fail($sformatf("%s: VETO set on a CPD channel or with no CPD channel", where));
  end
endfunction

// The engineering packet's SENT values count exactly the event packets
// before it, and each group in it satisfies the accounting identity.
function automatic void check_eng_packet(input int index);
  logic [31:0] words[$];
  logic [31:0] flux, lost, sent, resident;
  words = u_sink.received[index].words;
  if (32'(words[0][15:0]) != 32'(eng_sequence[15:0])) begin
    fail($sformatf(
         "engineering packet at cycle %0d has sequence %0d, expected %0d",
         u_sink.received[index].last_cycle,
         words[0][15:0],
         eng_sequence[15:0]
         ));
  end
  eng_sequence++;
  for (int channel = 0; channel < NumChannels; channel++) begin
    flux = words[eng_counter_word(channel, 0)];
    lost = words[eng_counter_word(channel, 1)];
    sent = words[eng_counter_word(channel, 2)];
    resident = words[eng_counter_word(channel, 3)];
    if (sent != 32'(stream_sent[channel])) begin
      fail($sformatf(
           "engineering packet at cycle %0d: SENT(%0d) %0d, stream shows %0d",
           u_sink.received[index].last_cycle,
           channel,
           sent,
           stream_sent[channel]
           ));
    end
    if (flux - lost - resident != sent) begin
      fail($sformatf(
           "engineering packet at cycle %0d: channel %0d FLUX %0d LOST %0d RESIDENT %0d SENT %0d",
           u_sink.received[index].last_cycle,
           channel,
           flux,
           lost,
           resident,
           sent
           ));
    end
  end
endfunction

// One readout sends its channels in increasing order under one sequence
// number, and a later readout has a later integration's number.
function automatic void check_spec_packet(input int index);
  logic [31:0] words[$];
  int channel;
  int number;
  string where;
  words = u_sink.received[index].words;
  channel = spec_channel(words[0]);
  number = int'(spec_sequence(words[SpecStatusWord]));
  where = $sformatf("spectrum packet of channel %0d ending at cycle %0d", channel,
                    u_sink.received[index].last_cycle);
  if (words[0][25:20] != 0) fail($sformatf("%s: header %08h has bits 25:20 set", where, words[0]));
  if (words[SpecStatusWord][15:3] != 0) begin
    fail($sformatf("%s: status word %08h has unnamed bits set", where, words[SpecStatusWord]));
  end
  if (words[3] > words[2]) begin
    fail($sformatf("%s: %0d live samples in an integration of %0d sample periods", where, words[3],
                   words[2]));
  end
  if (last_spec_sequence >= 0 && number == last_spec_sequence) begin
    if (channel <= last_spec_channel) begin
      fail($sformatf("%s: follows channel %0d in the same readout", where, last_spec_channel));
    end
  end else if (last_spec_sequence >= 0 && 16'(number - last_spec_sequence) > 16'h7fff) begin
    fail($sformatf("%s: sequence %0d after %0d", where, number, last_spec_sequence));
  end
  last_spec_channel  = channel;
  last_spec_sequence = number;
endfunction

// The packets of one record follow in increasing capture channel under one
// sequence number, and a later record has a later number.
function automatic void check_wave_packet(input int index);
  logic [31:0] words[$];
  logic [31:0] status;
  int capture;
  int number;
  string where;
  words = u_sink.received[index].words;
  capture = wave_capture(words[0]);
  number = int'(wave_sequence(words[0]));
  status = words[words.size()-1];
  where = $sformatf("waveform packet of capture channel %0d ending at cycle %0d", capture,
                    u_sink.received[index].last_cycle);
  if (wave_source(words[0]) > 2) fail($sformatf("%s: source %0d", where, wave_source(words[0])));
  if (words[1][31:28] != 0 || words[3][31:27] != 0 || words[3][15:10] != 0) begin
    fail($sformatf("%s: unnamed bits set in %08h or %08h", where, words[1], words[3]));
  end
  if (wave_pre_used(words[3]) > wave_length(words[3])) begin
    fail($sformatf("%s: PRE used %0d above LENGTH %0d", where, wave_pre_used(words[3]),
                   wave_length(words[3])));
  end
  if (status[31:7] != 0) fail($sformatf("%s: status word %08h has unnamed bits set", where, status));
  if (last_wave_sequence >= 0 && number == last_wave_sequence) begin
    if (capture <= last_wave_capture) begin
      fail($sformatf("%s: follows capture channel %0d of the same record", where,
                     last_wave_capture));
    end
  end else if (last_wave_sequence >= 0 && 16'(number - last_wave_sequence) > 16'h7fff) begin
    fail($sformatf("%s: sequence %0d after %0d", where, number, last_wave_sequence));
  end
  last_wave_capture  = capture;
  last_wave_sequence = number;
endfunction

function automatic void check_packet(input int index);
  logic [31:0] header;
  int words;
  header = u_sink.received[index].words[0];
  words  = u_sink.received[index].words.size();
  if (!packet_type_known(header)) begin
    fail(
        $sformatf(
        "unknown packet type in header %08h at cycle %0d", header, u_sink.received[index].last_cycle
        ));
    return;
  end
  if (packet_instance(header) != instance_id) begin
    fail($sformatf(
         "packet header %08h carries instance %0d, tied to %0d",
         header,
         packet_instance(
             header
         ),
         instance_id
         ));
  end
  if (is_wave_packet(header)) begin
    if (words < WaveHeadWords + 1 || words != wave_words(u_sink.received[index].words[3])) begin
      fail($sformatf("waveform packet ending at cycle %0d has %0d words", u_sink.received[index]
                     .last_cycle, words));
      return;
    end
    wave_packets++;
    check_wave_packet(index);
    return;
  end
  if (words != packet_words(header)) begin
    fail($sformatf(
         "packet header %08h ending at cycle %0d has %0d words, expected %0d",
         header,
         u_sink.received[index].last_cycle,
         words,
         packet_words(
             header
         )
         ));
    return;
  end
  if (is_event_packet(header)) begin
    event_packets++;
    check_event(u_sink.received[index].last_cycle, header, u_sink.received[index].words[1]);
  end else if (is_eng_packet(header)) begin
    eng_packets++;
    check_eng_packet(index);
  end else if (is_spec_packet(header)) begin
    spec_packets++;
    check_spec_packet(index);
  end else begin
    time_packets++;
    if (is_carry_packet(header)) begin
      current_stime = header_stime(header);
      // events after a time load are on a new scale
      if (carry_load(header)) begin
        foreach (seen_event[channel]) seen_event[channel] = 0;
      end
    end
  end
endfunction

// Packets that ended before the last reset release are not checked.
always @(posedge clk) begin
  while (stream_packets_checked < u_sink.received.size()) begin
    if (u_sink.received[stream_packets_checked].last_cycle >= last_reset_release) begin
      check_packet(int'(stream_packets_checked));
    end
    stream_packets_checked++;
  end
end

// The model needs the packet in progress when a FLUSH, a SNAP_ARM or a
// SNAP_ABORT acts. Half a cycle before that edge the sink holds the words
// accepted so far and TDATA the word presented at it.
always @(negedge clk) begin
  if (command_act_edge != 0 && cycle == command_act_edge) begin
    if (u_sink.words.size() > 0) $fdisplay(inputs_log, "%0d STREAM 1 %08h", cycle, u_sink.words[0]);
    else if (tvalid === 1'b1) $fdisplay(inputs_log, "%0d STREAM 1 %08h", cycle, tdata);
    else $fdisplay(inputs_log, "%0d STREAM 0 00000000", cycle);
  end
end

// group reads

function automatic longint unsigned sent_on_stream(input int channel, input longint unsigned upto);
  longint unsigned count;
  count = 0;
  foreach (u_sink.received[index]) begin
    if (u_sink.received[index].last_cycle >= last_reset_release &&
        u_sink.received[index].last_cycle <= upto &&
        is_event_packet(
            u_sink.received[index].words[0]
        ) && event_channel(
            u_sink.received[index].words[0]
        ) == channel)
      count++;
  end
  return count;
endfunction

// Read one channel's FLUX, LOST, SENT and RESIDENT. The FLUX read latches the
// group in the first cycle of its access phase (setup edge + 1) and sees every
// increment three cycles before that, so SENT must equal the event packets whose
// last word was accepted by the setup edge - 2.
task automatic read_group(input int channel, output logic [31:0] flux, output logic [31:0] lost,
                          output logic [31:0] sent, output logic [31:0] resident);
  longint unsigned setup_edge;
  longint unsigned done_edge;
  longint unsigned low;
  apb_read(FLUX(channel), flux);
  setup_edge = apb_setup_cycle;
  done_edge  = apb_last_cycle;
  apb_read(LOST(channel), lost);
  apb_read(SENT(channel), sent);
  apb_read(RESIDENT(channel), resident);
  $fdisplay(reads_log, "%0d %0d %0d %0d %0d %0d %0d", done_edge, setup_edge, channel, flux, lost,
            sent, resident);
  if (flux - lost - resident != sent) begin
    fail($sformatf(
         "channel %0d group read at cycle %0d: FLUX %0d - LOST %0d - RESIDENT %0d != SENT %0d",
         channel,
         done_edge,
         flux,
         lost,
         resident,
         sent
         ));
  end
  low = sent_on_stream(channel, setup_edge - 2);
  if (sent != 32'(low)) begin
    fail($sformatf(
         "channel %0d group read at cycle %0d: SENT %0d, stream shows %0d",
         channel,
         done_edge,
         sent,
         low
         ));
  end
endtask

task automatic read_all_groups();
  logic [31:0] flux, lost, sent, resident;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
  end
endtask

// end of test

task automatic finish_test();
  int total;
  if (rst_n) begin
    wait_stream_idle(256, 4_000_000);
    read_all_groups();
  end
  repeat (2) @(posedge clk);
  u_burst.end_log();
  total = errors + u_sink.errors + u_adc.errors + u_burst.errors;
  $display(
      "tb: %0d packets (%0d event, %0d time, %0d engineering, %0d spectrum, %0d waveform), %0d cycles",
      u_sink.packets, event_packets, time_packets, eng_packets, spec_packets, wave_packets, cycle);
  $fclose(inputs_log);
  $fclose(packets_log);
  $fclose(reads_log);
  $fclose(feed_log);
  if (total == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", total);
  $finish;
endtask
