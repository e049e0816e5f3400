// Random cycle loop of the formal benches

// The including bench declares clk, stop and cycles, and the tasks drive(reset) and
// report(cycles_done).
task automatic run_cycles(input int stop_odds);
  if ($value$plusargs("CYCLES=%d", cycles)) begin
  end
  stop <= 1'b0;
  drive(1'b1);
  repeat (4) @(posedge clk) drive(1'b1);
  for (int i = 0; i < cycles; i++) begin
    @(posedge clk);
    // Hold stop for a while now and then
    if ($urandom_range(stop_odds - 1) == 0) begin
      stop <= !stop;
    end
    drive($urandom_range(19999) == 0);
    if ((i + 1) % 5000 == 0) begin
      report(i + 1);
    end
  end
endtask
