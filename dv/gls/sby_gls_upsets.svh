// UPSETS ON THE NETLIST
// Every unit and every register voter keeps its own module in the netlist,
// so a copy is reached by its RTL instance path. Each bit of a copy is a
// flop named after the bit and its reset value (SDFFE_PN0P or PN1P), whose
// state is a variable named IQ after the Liberty function. The state is
// forced and released before the next edge, so the flop holds the wrong
// value for one edge as in the RTL test. A name missing from the netlist
// stops the build of the netlist testbench.
`define SBY_FORMAT_COPY1 format_copy1()
`define SBY_ALLOC_COPY0 alloc_copy0()
`define SBY_ALLOC_COPY2 alloc_copy2()

function automatic logic [4:0] format_copy1();
  return {
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[4] ,
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[3] ,
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[2] ,
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[1] ,
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[0]
  };
endfunction

function automatic logic [6:0] alloc_copy0();
  return {
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[6] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[5] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[4] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[3] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[2] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[1] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[0]
  };
endfunction

function automatic logic [6:0] alloc_copy2();
  return {
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[6] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[5] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[4] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[3] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[2] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[1] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[0]
  };
endfunction

task automatic upset_format_copy(logic [4:0] wrong);
  @(posedge i_clk);
  #1;
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[0]$_SDFFE_PN0P_/IQ = wrong[0];
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[1]$_SDFFE_PN1P_/IQ = wrong[1];
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[2]$_SDFFE_PN0P_/IQ = wrong[2];
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[3]$_SDFFE_PN0P_/IQ = wrong[3];
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[4]$_SDFFE_PN0P_/IQ = wrong[4];
  #1;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[0]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[1]$_SDFFE_PN1P_/IQ ;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[2]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[3]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[4]$_SDFFE_PN0P_/IQ ;
endtask

task automatic upset_alloc_copy(logic [6:0] wrong);
  @(posedge i_clk);
  #1;
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[0]$_SDFFE_PN0P_/IQ = wrong[0];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[1]$_SDFFE_PN0P_/IQ = wrong[1];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[2]$_SDFFE_PN0P_/IQ = wrong[2];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[3]$_SDFFE_PN0P_/IQ = wrong[3];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[4]$_SDFFE_PN0P_/IQ = wrong[4];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[5]$_SDFFE_PN0P_/IQ = wrong[5];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[6]$_SDFFE_PN0P_/IQ = wrong[6];
  #1;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[0]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[1]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[2]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[3]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[4]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[5]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[6]$_SDFFE_PN0P_/IQ ;
endtask
