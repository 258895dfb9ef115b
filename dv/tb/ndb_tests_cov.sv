// Top-level tests of error paths and rare cases
class ndb_tests_cov extends ndb_tests;

  function new(ndb_env env);
    super.new(env);
  endfunction

  static task automatic dispatch(input ndb_env env, input string name, output bit found);
    ndb_tests_cov tests;
    tests = new(env);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask

endclass
