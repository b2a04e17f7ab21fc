// Random settings, background, bursts, live gaps, commits, interrupt writes and reads from a script

task automatic test_burst_random();
  int script;
  longint unsigned done;
  string kind;
  logic [11:0] addr;
  logic [31:0] data;
  logic [7:0] strb;
  logic [31:0] value;
  logic slverr;
  int count;

  power_on();
  configure();
  enable_at(param("enable_at"));
  script = $fopen({out_dir, "/apb.txt"}, "r");
  if (script == 0) begin
    fail("cannot read apb.txt");
    return;
  end
  while (!$feof(script)) begin
    count = $fscanf(script, "%d %s %h %h %h\n", done, kind, addr, data, strb);
    if (count != 5) begin
      if (count > 0) fail("malformed line in apb.txt");
      break;
    end
    wait_edge(done - 4);
    if (kind == "W") apb_write_status(addr, data, strb[3:0], slverr, strb[6:4]);
    else apb_read_status(addr, value, slverr, strb[6:4]);
    if (apb_last_cycle != done) fail($sformatf("scripted transfer done at %0d, meant for %0d", apb_last_cycle,
                                               done));
  end
  $fclose(script);
  run_until(param("end") - 1000);
endtask
