package tq_stats_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    case (name)
      default: return null;
    endcase
  endfunction
endpackage
