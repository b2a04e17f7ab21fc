// Spectrum views of the stream and spectrum flight procedures, included in the testbench scope

typedef longint unsigned spec_counts_t[SpecBins];

typedef struct {
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  int channel;
  longint unsigned start;
  longint unsigned length;
  longint unsigned live;
  spec_counts_t counts;
  int number;
  bit extended;
  bit uncorrectable;
  bit settings;
} spectrum_t;

localparam longint SpecSamplesPerMs = 112_500;

// stimulus sample at which sample index 0 of the current lock was taken
longint lock_sample = 0;

function automatic spectrum_t decode_spectrum(input int index);
  spectrum_t spectrum;
  logic [31:0] words[$];
  words = u_sink.received[index].words;
  spectrum.first_cycle = u_sink.received[index].first_cycle;
  spectrum.last_cycle = u_sink.received[index].last_cycle;
  spectrum.channel = spec_channel(words[0]);
  spectrum.start = spec_start_time(words[0], words[1]);
  spectrum.length = words[2];
  spectrum.live = words[3];
  for (int bin = 0; bin < SpecBins; bin++) spectrum.counts[bin] = words[SpecFirstBin+bin];
  spectrum.number = int'(spec_sequence(words[SpecStatusWord]));
  spectrum.extended = spec_extended(words[SpecStatusWord]);
  spectrum.uncorrectable = spec_uncorrectable(words[SpecStatusWord]);
  spectrum.settings = spec_settings(words[SpecStatusWord]);
  return spectrum;
endfunction

// Whole spectrum packets since the last reset, of one channel or of all (channel < 0)
function automatic void spectra_of(input int channel, ref spectrum_t found[$]);
  found.delete();
  foreach (u_sink.received[index]) begin
    if (u_sink.received[index].last_cycle >= last_reset_release &&
        u_sink.received[index].words.size() == SpecWords &&
        is_spec_packet(u_sink.received[index].words[0]) &&
        (channel < 0 || spec_channel(u_sink.received[index].words[0]) == channel)) begin
      found.push_back(decode_spectrum(index));
    end
  end
endfunction

// Spectrum of one channel from the integration with the given sequence number
function automatic bit spectrum_of(input int channel, input int number, output spectrum_t found);
  spectrum_t all[$];
  spectra_of(channel, all);
  foreach (all[index]) begin
    if (all[index].number == number) begin
      found = all[index];
      return 1;
    end
  end
  return 0;
endfunction

function automatic longint unsigned spectrum_total(input spectrum_t spectrum);
  longint unsigned total;
  total = 0;
  foreach (spectrum.counts[bin]) total += spectrum.counts[bin];
  return total;
endfunction

function automatic int peak_bin(input spec_counts_t counts);
  int peak;
  peak = 0;
  foreach (counts[bin]) if (counts[bin] > counts[peak]) peak = bin;
  return peak;
endfunction

// Sample time of an event's time tag, with STime followed through the carry
// packets before it
function automatic void event_times(input int channel, ref event_t found[$],
                                    ref longint unsigned times[$]);
  logic [23:0] stime;
  logic [23:0] event_stime;
  logic [31:0] header;
  found.delete();
  times.delete();
  stime = '0;
  foreach (u_sink.received[index]) begin
    if (u_sink.received[index].last_cycle < last_reset_release) continue;
    header = u_sink.received[index].words[0];
    if (is_carry_packet(header)) begin
      stime = header_stime(header);
    end else if (is_event_packet(header) && u_sink.received[index].words.size() == EventWords &&
                 (channel < 0 || event_channel(header) == channel)) begin
      event_stime = stime - 24'((stime[3:0] - event_stime_lsb(u_sink.received[index].words[1])) &
                                4'hf);
      found.push_back('{u_sink.received[index].last_cycle, header,
                        u_sink.received[index].words[1]});
      times.push_back({event_stime, event_ptime(u_sink.received[index].words[1])});
    end
  end
endfunction

// The histogram that a channel's events on the stream make over sample
// times [start, start + length), binned with the given CH_SPEC value. It
// equals the spectrum only when no event was lost and none was reported
// near a boundary.
function automatic void stream_histogram(input int channel, input longint unsigned start,
                                         input longint unsigned length,
                                         input logic [31:0] bin_map, output spec_counts_t counts);
  event_t found[$];
  longint unsigned times[$];
  foreach (counts[bin]) counts[bin] = 0;
  event_times(channel, found, times);
  foreach (found[index]) begin
    if (times[index] >= start && times[index] < start + length) begin
      counts[spec_bin_of(event_class_of(found[index].header),
                         int'(event_payload(found[index].header) [15:0]), bin_map)]++;
    end
  end
endfunction

function automatic void expect_spectrum(input string what, input spectrum_t spectrum,
                                        input spec_counts_t expected);
  int mismatches;
  mismatches = 0;
  foreach (expected[bin]) begin
    if (spectrum.counts[bin] != expected[bin]) begin
      if (mismatches < 4) begin
        fail($sformatf("%s, channel %0d integration %0d: bin %0d holds %0d, the stream gives %0d",
                       what, spectrum.channel, spectrum.number, bin, spectrum.counts[bin],
                       expected[bin]));
      end
      mismatches++;
    end
  end
  if (mismatches > 4) fail($sformatf("%s: %0d more bins differ", what, mismatches - 4));
endfunction

// Every channel of the mask sent exactly one spectrum of the integration,
// and no other channel did.
function automatic void expect_readout(input int number, input logic [15:0] mask);
  spectrum_t all[$];
  int seen[NumChannels];
  foreach (seen[channel]) seen[channel] = 0;
  spectra_of(-1, all);
  foreach (all[index]) if (all[index].number == number) seen[all[index].channel]++;
  foreach (seen[channel]) begin
    expect_count($sformatf("spectra of channel %0d in integration %0d", channel, number),
                 seen[channel], mask[channel] ? 1 : 0);
  end
endfunction

// flight procedures

task automatic set_spectrum_bins(input int channel, input int unsigned offset,
                                 input int unsigned shift);
  apb_write(CH_SPEC(channel), spec_bins(offset, shift));
endtask

task automatic spectra_enable(input int unsigned period_ms, input logic [15:0] mask);
  apb_write(SPEC_PERIOD, period_ms);
  apb_write(SPEC_MASK, 32'(mask));
  apb_write(SPEC_CTRL, SPEC_ENABLE);
  commit_and_wait();
endtask

task automatic spectra_disable();
  apb_write(SPEC_CTRL, 32'h0);
  commit_and_wait();
endtask

// Wait for a readout to start and then for its bank to be sent and cleared.
task automatic wait_spectrum_readout(input longint limit = 400_000);
  wait_status(StatusSpecBusy, 1'b1, limit);
  wait_status(StatusSpecBusy, 1'b0, limit);
endtask

// Wait until count spectrum packets have arrived since the last reset.
task automatic wait_spectra(input int count, input longint limit);
  spectrum_t all[$];
  longint unsigned start;
  start = cycle;
  forever begin
    spectra_of(-1, all);
    if (all.size() >= count) return;
    if (cycle - start > limit) begin
      fail($sformatf("%0d of %0d spectrum packets after %0d cycles", all.size(), count, limit));
      return;
    end
    wait_cycles(64);
  end
endtask

// Find where sample index 0 lies in stimulus samples. TIME_NOW_LO returns
// PTime as it stood three cycles before the first cycle of its access phase.
task automatic measure_lock();
  logic [31:0] ptime;
  apb_read(TIME_NOW_LO, ptime);
  lock_sample = longint'((apb_setup_cycle + 1 - 3) / 4) - longint'(ptime[23:0]);
  note($sformatf("sample index 0 is stimulus sample %0d", lock_sample));
endtask

// Stimulus sample of the millisecond boundary of the given index
function automatic longint boundary_sample(input int index);
  return lock_sample + longint'(index) * SpecSamplesPerMs;
endfunction

// Read FLUX of every channel.
task automatic read_all_flux(output longint unsigned flux[NumChannels]);
  logic [31:0] flux_now, lost, sent, resident;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux_now, lost, sent, resident);
    flux[channel] = flux_now;
  end
endtask
