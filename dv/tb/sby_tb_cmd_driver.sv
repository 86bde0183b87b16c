// Command port driver with its own model of the decoder rules.
module sby_tb_cmd_driver (
    input  logic       i_clk,
    input  logic       i_smp,
    output logic [7:0] o_cmd,
    output logic       o_rst_n
);
  import sby_tb_pkg::*;

  int  needed;
  byte header;
  int  nibbles[$];
  int  value;

  initial begin
    o_cmd   = SYMBOL_IDLE;
    o_rst_n = 1'b0;
  end

  // DRIVE, AWAY FROM THE ACTIVE EDGE
  always @(negedge i_clk) begin
    byte next_symbol;
    bit  next_rst_n;
    next_symbol = SYMBOL_IDLE;
    next_rst_n  = o_rst_n;
    if (cmd_symbols.size() > 0) begin
      next_symbol = cmd_symbols.pop_front();
      next_rst_n  = cmd_rst_n.pop_front();
    end
    // The first cycle after a reset opens a new epoch of checks
    if (next_rst_n && !o_rst_n) tb_epoch_end(1'b0);
    o_cmd   <= next_symbol;
    o_rst_n <= next_rst_n;
  end

  // DECODER MODEL, ONE SYMBOL PER CYCLE
  function automatic void command_error(byte symbol);
    cmd_errors++;
    needed = 0;
    cmd_locked = (symbol == SYMBOL_SYNC);
  endfunction

  function automatic void command_done();
    value = 0;
    foreach (nibbles[i]) value = (value << 4) | nibbles[i];
    case (header)
      SYMBOL_TRIGGER: sb.on_trigger_cmd(value & 'hFF, cycle, 1'b1);
      SYMBOL_READ:   void'(sb.on_read_cmd(value & 'hFF));
      SYMBOL_WRITE:   sb.on_write_cmd((value >> 16) & 'hFF, value & 'hFFFF);
      default:  ;
    endcase
  endfunction

  always @(posedge i_smp) begin
    if (!o_rst_n) begin
      cmd_locked = 0;
      needed = 0;
    end else if (!cmd_locked) begin
      if (o_cmd == SYMBOL_SYNC) cmd_locked = 1;
    end else if (needed == 0) begin
      case (o_cmd)
        SYMBOL_IDLE, SYMBOL_SYNC, SYMBOL_CLEAR: ;
        SYMBOL_TRIGGER, SYMBOL_READ: begin
          header = o_cmd;
          needed = 2;
          nibbles.delete();
        end
        SYMBOL_WRITE: begin
          header = o_cmd;
          needed = 6;
          nibbles.delete();
        end
        default: command_error(o_cmd);
      endcase
    end else if (o_cmd[7:4] == 4'h4) begin
      nibbles.push_back(int'(o_cmd[3:0]));
      needed--;
      if (needed == 0) command_done();
    end else begin
      command_error(o_cmd);
    end
    if (o_cmd != SYMBOL_IDLE || !o_rst_n) last_activity = cycle;
  end
endmodule
