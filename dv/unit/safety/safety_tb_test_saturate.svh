// safety_tb_test_saturate (+test=saturate): the occurrence count saturates at 65535. One array
// port reports the same source and address in every cycle for 65540 cycles (one pending
// register, selected in the cycle it is reloaded, so nothing is dropped); the record then
// reads count 65535 and keeps it.
class safety_tb_test_saturate extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  task run();
    localparam int unsigned NumEvents = 65540;
    env.ticks(3);
    for (int unsigned i = 0; i < NumEvents; i++) begin
      put_event(0, 5'd3, 56'h0012_3456_7800, 8'(i), SevCorrected);
      env.tick();
    end
    env.drain();
    env.expect_true(env.m.n_merge == 0, "events of a single source joined a waiting one");
    env.expect_true(env.m.n_sat == NumEvents - 65535, "saturation count of the model");
    expect_record(0, info_word(SevCorrected, 5'd3, 8'(NumEvents - 1), 65535), 56'h0012_3456_7800);
    put_event(0, 5'd3, 56'h0012_3456_7800, 8'hAA, SevUncorrected);
    env.tick();
    env.drain();
    expect_record(0, info_word(SevUncorrected, 5'd3, 8'hAA, 65535), 56'h0012_3456_7800);
    expect_stat(64'h3FF, 64'h001, "one record, no overflow, nothing dropped");
  endtask
endclass
