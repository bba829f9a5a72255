// Cases that catch the mutants of the table

package coc_tb_mut_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;
  import coc_tb_env_pkg::*;
  import coc_tb_tests_pkg::*;
  import coc_tb_slices_pkg::*;
  import coc_tb_train_pkg::*;
  import coc_tb_track_pkg::*;
  import coc_tb_share_pkg::*;
  import coc_tb_regs_pkg::*;

  class tb_mut_tests extends tb_regs_tests;
    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      super.new(bus, driver, model, subchs, nibbles, ranks, width);
    endfunction

    task run(string name);
      case (name)
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
