// TESTS OF BOUND CHECKERS ACROSS RESETS AND DROPPED DATA
class mhn_tests_checkers extends mhn_tests_report;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
endfunction

// DISPATCH
task run_test(string name);
  case (name)
    default: super.run_test(name);
  endcase
endtask

endclass
