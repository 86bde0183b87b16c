class sby_tb_drain;
  int itagl;
  sby_tb_trigger use_of;
  sby_tb_region_t regions[$];
  longint read_cycle;
  longint next_due;
  longint last_activity;
  int beats_sent;
  int stall_after_first;
  int last_qrow = -1;  // of the latest beat sent

  function new(int itagl, sby_tb_trigger use_of, longint read_cycle, longint first_due);
    this.itagl = itagl;
    this.use_of = use_of;
    this.read_cycle = read_cycle;
    this.last_activity = read_cycle;
    this.next_due = first_due;
  endfunction
endclass
