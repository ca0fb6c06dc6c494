// TESTS OF WRITE DATA THAT MEETS ITS NODE'S QUARANTINE
class mhn_tests_quar_wait extends mhn_tests_reset;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// DISPATCH
task run_test(string name);
  case (name)
    default: super.run_test(name);
  endcase
endtask

endclass
