// Inverted inputs and input trims at both ends of the range, in both trigger modes

typedef struct {
  int channel;
  logic [31:0] mode;
  int trim;
  int lo;
  int hi;
} input_setting_t;

task automatic test_inverted_trimmed_inputs();
  input_setting_t settings[$];
  event_t found[$];

  // Inverted channels see 16383 - 15000 = 1383 plus the pulse. FIXED
  // thresholds sit 40 and 64 counts over the trimmed pedestal.
  settings = '{
      '{0, BASELINE_SUB | MODE_INVERT, 0, 40, 64},
      '{1, BASELINE_SUB | MODE_INVERT, -8192, 40, 64},
      '{2, FIXED | MODE_INVERT, 0, 1423, 1447},
      '{3, FIXED | MODE_INVERT, 8191, 9614, 9638},
      '{4, BASELINE_SUB, -8192, 40, 64},
      '{5, FIXED, 1200, 2240, 2264},
      '{6, BASELINE_SUB | MODE_INVERT, 8191, 40, 64},
      '{7, FIXED | MODE_INVERT, -1000, 423, 447}
  };

  bring_up();
  foreach (settings[index]) begin
    apb_write(CH_MODE(settings[index].channel), settings[index].mode);
    apb_write(CH_TRIM(settings[index].channel), 32'(settings[index].trim) & 32'h3fff);
    apb_write(CH_THR(settings[index].channel), thr(settings[index].lo, settings[index].hi));
  end
  commit_and_wait();
  start_acquisition();

  wait_sample(param("end") - 200);
  stop_acquisition();
  wait_stream_idle(64, 100_000);

  // energies are compared with the model, so here only the count and class
  foreach (settings[index]) begin
    events_of(settings[index].channel, found);
    expect_count($sformatf("channel %0d events", settings[index].channel), found.size(), param(
                 "pulses_per_channel"));
    foreach (found[event_index]) begin
      expect_count($sformatf("channel %0d event %0d class", settings[index].channel, event_index),
                   event_class_of(found[event_index].header), CLASS_NORMAL);
    end
  end
endtask
