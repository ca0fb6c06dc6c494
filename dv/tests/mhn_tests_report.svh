// TESTS OF RESPONSE PHASES, RESPERR AND FAULT RECORD FIELDS
class mhn_tests_report extends mhn_tests_poison;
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
