// Copy coverage tests

// Back-end errors on the source and on the destination of Copies in both entry formats,
// one Copy at a time
class test_copy_step_errors extends tb_copy_test;
  localparam int PLAIN512 = 1;
  localparam int PI512 = 3;
  localparam int GUARD32 = 7;
  localparam int GUARD64 = 8;
  localparam int META512 = 9;

  int cases;

  function new(tb_env env);
    super.new(env);
    watchdog = 8_000_000;
  endfunction

  // Run one Copy whose back end fails the given step (0 source, 1 destination)
  task fail_step(int nsid, int step, bit [10:0] status, int ranges, bit sgl);
    int nlbs[$];
    int most = env.be.ns[nsid-1].lba4k ? 32 : 256;
    string what = $sformatf("namespace %0d, %s fails with %03h", nsid, step ? "destination" : "source", status);
    tb_copy_cmd c;

    // Build the ranges within one data slot
    for (int r = 0; r < ranges; r++) nlbs.push_back(tb_urand_range(0, most / ranges - 1));
    c = make(1 + cases % 2, nsid, nlbs, sgl);

    // Fail the step, then predict
    void'(env.be.copy_fault(step, status, 0, 0, c.ranges[0].slba));
    copy.predict(c);
    if (c.exp_status[0] != status || c.fail_step != (step ? TB_COPY_DESTINATION : TB_COPY_SOURCE))
      tb_log::error($sformatf("%s: the model predicts %s after the %s step", what, c.exp_text(),
                              tb_copy_step_name(c.fail_step)));
    tb_log::info($sformatf("%s: %s", what, c.describe()));
    copy.run(c);

    // Check the descriptors the Copy sent
    if (c.cqe_seen && c.cqe[123:113] != status)
      tb_log::error($sformatf("%s: %s completed with %03h", what, c.name(), c.cqe[123:113]));
    if (!c.source_seen) tb_log::error($sformatf("%s: %s sent no source descriptor", what, c.name()));
    if (c.dest_seen != step)
      tb_log::error($sformatf("%s: %s %s a destination descriptor", what, c.name(), c.dest_seen ? "sent" : "did not send"));
    env.be.clear_copy_faults();
    cases++;
  endtask

  virtual task body();
    int namespaces_all[5] = '{PLAIN512, PI512, GUARD32, GUARD64, META512};
    setup();
    foreach (namespaces_all[i]) begin
      tb_log::info($sformatf("namespace %0d, format %0d", namespaces_all[i], copy.suited_format(namespaces_all[i])));
      fail_step(namespaces_all[i], 0, `SMB_ST_READ_ERROR, tb_urand_range(1, 6), i % 2);
      fail_step(namespaces_all[i], 1, `SMB_ST_WRITE_FAULT, tb_urand_range(1, 6), 1 - i % 2);
      fail_step(namespaces_all[i], 0, `SMB_ST_INTERNAL_ERROR, tb_urand_range(17, 32), 0);
      fail_step(namespaces_all[i], 1, `SMB_ST_INTERNAL_ERROR, tb_urand_range(17, 32), 1);
    end
    finish();
    if (cases != 20) tb_log::error($sformatf("%0d back-end error cases run, expected 20", cases));
  endtask
endclass

function automatic tb_test tb_create_copy_cov_test(string name, tb_env env);
  test_copy_step_errors t_copy_step_errors;
  case (name)
    "copy_step_errors": begin
      t_copy_step_errors = new(env);
      return t_copy_step_errors;
    end
    default: return null;
  endcase
endfunction
