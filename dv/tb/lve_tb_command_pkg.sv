package lve_tb_command_pkg;

  import lve_pkg::*;
  import lve_tb_pkg::*;
  import lve_tb_tests_pkg::*;
  import lve_tb_mc_pkg::*;

  function automatic lve_test lve_command_test_factory(string name, lve_env env);
    case (name)
      default: return null;
    endcase
  endfunction

endpackage
