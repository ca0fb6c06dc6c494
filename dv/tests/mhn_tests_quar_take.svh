// TESTS OF ANSWERS AND OPERANDS TAKEN AS THEIR NODE IS QUARANTINED
class mhn_tests_quar_take extends mhn_tests_quar_wait;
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
