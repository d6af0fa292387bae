// Error, abort, ring and reset tests of the top-level testbench.
class bz_tb_top_err_env extends bz_tb_top_env;

  function new(virtual bz_tb_top_if top_vif, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_vif, axi_store, apb_port, rows, cols, banks, lanes);
  endfunction

  virtual task run_test(string name);
    case (name)
      default: super.run_test(name);
    endcase
  endtask

endclass
