class btw_tb_cover_tests extends btw_tb_suite;

  function new(btw_tb_env env, string cases);
    super.new(env, cases);
  endfunction

  // a second copy of a number on line A, then a number beyond the window in a
  // good frame makes the session stale until it is enabled again
  task test_stale();
    int unsigned value;
    int started;
    setup(0);
    directed_tables();
    env.session_enable(0, 1000);
    env.arm();
    env.exact = 1;

    env.send(0, single(0, 1000, 7, 0, 10));
    env.wait_quiet();
    started = env.messages_started;
    env.send(0, single(0, 1000, 7, 0, 10));
    env.wait_quiet();
    env.check(env.messages_started == started, "no hedge from a second copy on line A");
    env.check_state();

    env.send(0, single(0, 1001 + 512, 7, 0, 10));
    env.wait_quiet();
    env.check(env.messages_started == started, "no hedge from a number beyond the window");
    env.check_state();
    env.reg_read(BTW_SESSION_STATE, value);
    env.check(value[1:0] == 3, $sformatf("session 0 stale, state %0d", value[1:0]));

    env.session_enable(0, 2000);
    env.send(0, single(0, 2000, 7, 0, 10));
    env.wait_quiet();
    env.check_state();
    env.reg_read(BTW_SESSION_STATE, value);
    env.check(value[1:0] == 1, $sformatf("session 0 live after enable, state %0d", value[1:0]));
  endtask

  virtual task run(string name);
    case (name)
      "stale": test_stale();
      default: super.run(name);
    endcase
  endtask
endclass
