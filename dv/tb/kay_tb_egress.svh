// ============================================================================
// kay_tb_egress.svh
// Switch-core model of one egress port
// ============================================================================

typedef enum int {
  READY_OPEN,
  READY_RANDOM,
  READY_LONG,
  READY_HELD
} kay_ready_e;

class kay_egress_sink;
  int                 port;
  virtual kay_axis_if vif;
  kay_env             env;

  kay_ready_e         mode = READY_OPEN;
  int                 ready_permille = 600;
  int                 hold_min = 100;
  int                 hold_max = 1500;
  int                 open_min = 50;
  int                 open_max = 600;

  kay_packet          current;
  int                 phase_left;
  bit                 phase_open = 1;
  int                 packets_seen;
  longint             last_activity;
  bit                 in_packet;

  function new(int port, virtual kay_axis_if vif, kay_env env);
    this.port = port;
    this.vif = vif;
    this.env = env;
  endfunction

  function bit next_ready();
    case (mode)
      READY_OPEN: return 1'b1;
      READY_RANDOM: return $urandom_range(999, 0) < ready_permille;
      READY_HELD: return 1'b0;
      default: begin
        if (phase_left <= 0) begin
          phase_open = !phase_open;
          phase_left = phase_open ? $urandom_range(open_max, open_min) : $urandom_range(hold_max, hold_min);
        end
        phase_left--;
        return phase_open;
      end
    endcase
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        current = null;
        in_packet = 0;
      end else if (vif.tvalid && vif.tready) begin
        if (current == null) begin
          current = new();
          current.port = port;
          current.first_time = now;
          in_packet = 1;
        end
        current.beats.push_back(vif.tdata);
        current.keeps.push_back(vif.tkeep);
        current.users.push_back(vif.tuser);
        last_activity = now;
        if (vif.tlast) begin
          current.last_time = now;
          packets_seen++;
          env.sb.on_egress(current);
          current = null;
          in_packet = 0;
        end
      end
      vif.tready <= next_ready();
    end
  endtask
endclass
