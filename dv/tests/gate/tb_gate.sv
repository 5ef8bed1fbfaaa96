module tb_gate;

`ifdef NC_LANES
  parameter int LANES = `NC_LANES;
`else
  parameter int LANES = 8;
`endif

  localparam int SYM_W = 9;
  localparam int DEC_W = 8;
  localparam int ANGLE_W = 12;
  localparam int EPOCH_W = 8;
  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int STRB_W = 4;
  localparam int DEFAULT_MAX_CYCLES = 100000;

  typedef logic [LANES-1:0][SYM_W-1:0] sym_lanes_t;
  typedef logic [LANES-1:0][DEC_W-1:0] dec_lanes_t;
  typedef logic [LANES-1:0][ANGLE_W-1:0] angle_lanes_t;

  logic                       i_clk;
  logic                       i_rst_n;
  logic                       i_psel;
  logic                       i_penable;
  logic                       i_pwrite;
  logic         [ ADDR_W-1:0] i_paddr;
  logic         [ DATA_W-1:0] i_pwdata;
  logic         [ STRB_W-1:0] i_pstrb;
  logic         [        2:0] i_pprot;
  logic                       o_pready;
  logic         [ DATA_W-1:0] o_prdata;
  logic                       o_pslverr;
  logic                       i_x_valid;
  sym_lanes_t                 i_x_sym_i;
  sym_lanes_t                 i_x_sym_q;
  logic                       i_y_valid;
  sym_lanes_t                 i_y_sym_i;
  sym_lanes_t                 i_y_sym_q;
  logic                       o_x_valid;
  sym_lanes_t                 o_x_sym_i;
  sym_lanes_t                 o_x_sym_q;
  dec_lanes_t                 o_x_dec;
  angle_lanes_t               o_x_phase;
  logic         [EPOCH_W-1:0] o_x_epoch;
  logic                       o_y_valid;
  sym_lanes_t                 o_y_sym_i;
  sym_lanes_t                 o_y_sym_q;
  dec_lanes_t                 o_y_dec;
  angle_lanes_t               o_y_phase;
  logic         [EPOCH_W-1:0] o_y_epoch;

  nc_top u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .o_pready (o_pready),
      .o_prdata (o_prdata),
      .o_pslverr(o_pslverr),
      .i_x_valid(i_x_valid),
      .i_x_sym_i(i_x_sym_i),
      .i_x_sym_q(i_x_sym_q),
      .i_y_valid(i_y_valid),
      .i_y_sym_i(i_y_sym_i),
      .i_y_sym_q(i_y_sym_q),
      .o_x_valid(o_x_valid),
      .o_x_sym_i(o_x_sym_i),
      .o_x_sym_q(o_x_sym_q),
      .o_x_dec  (o_x_dec),
      .o_x_phase(o_x_phase),
      .o_x_epoch(o_x_epoch),
      .o_y_valid(o_y_valid),
      .o_y_sym_i(o_y_sym_i),
      .o_y_sym_q(o_y_sym_q),
      .o_y_dec  (o_y_dec),
      .o_y_phase(o_y_phase),
      .o_y_epoch(o_y_epoch)
  );

  // cycle c runs from rising edge c to rising edge c + 1
  int cycle;
  int out_count_x;
  int out_count_y;
  int unknown_cycles;
  int watched_cycles;
  int max_cycles;
  int log_file;
  bit released;
  bit slot_used;
  bit apb_idle_after;
  event sample;

  wire [2*EPOCH_W+3:0] controls = {o_x_valid, o_y_valid, o_pready, o_pslverr, o_x_epoch, o_y_epoch};

  // 480 MHz clock, with a sample point just before each rising edge
  initial begin
    i_clk = 0;
    forever begin
      #1041ps;
      monitor();
      ->sample;
      #1ps;
      i_clk = 1;
      cycle++;
      #1041ps;
      i_clk = 0;
    end
  end

  // inputs are driven at time 0 for cycle 0 and at the falling edge of every later cycle
  task automatic next_cycle();
    if (!slot_used) begin
      slot_used = 1;
    end else begin
      @(negedge i_clk);
    end
  endtask

  task automatic drive_idle();
    i_x_valid = 0;
    i_y_valid = 0;
    i_x_sym_i = '0;
    i_x_sym_q = '0;
    i_y_sym_i = '0;
    i_y_sym_q = '0;
  endtask

  task automatic apb_idle();
    i_psel    = 0;
    i_penable = 0;
    i_pwrite  = 0;
    i_paddr   = '0;
    i_pwdata  = '0;
    i_pstrb   = '0;
    i_pprot   = '0;
  endtask

  task automatic apb_transfer(input bit write, input logic [ADDR_W-1:0] addr,
                              input logic [DATA_W-1:0] data);
    int setup_cycle;
    logic [DATA_W-1:0] read_data;
    logic error;
    bit done;

    next_cycle();
    drive_idle();
    i_psel    = 1;
    i_penable = 0;
    i_pwrite  = write;
    i_paddr   = addr;
    i_pwdata  = write ? data : '0;
    i_pstrb   = write ? '1 : '0;
    setup_cycle = cycle;

    done = 0;
    while (!done) begin
      next_cycle();
      i_penable = 1;
      @(sample);
      if (cycle > max_cycles) begin
        $error("APB transfer to %h not ready by cycle %0d", addr, cycle);
        finish_run();
      end
      if (o_pready === 1'b1) begin
        done = 1;
        read_data = o_prdata;
        error = o_pslverr;
      end else if (o_pready !== 1'b0) begin
        $error("cycle %0d: o_pready is %b in an access phase", cycle, o_pready);
      end
    end
    if (write) begin
      $fdisplay(log_file, "write %0d %0d %h %h %b", setup_cycle, cycle, addr, data, error);
    end else begin
      $fdisplay(log_file, "read %0d %0d %h %b %b", setup_cycle, cycle, addr, error, read_data);
    end
    apb_idle_after = 1;
  endtask

  // the bus goes idle in the cycle after an access unless another transfer follows
  task automatic end_transfer();
    if (apb_idle_after) begin
      apb_idle();
      apb_idle_after = 0;
    end
  endtask

  task automatic finish_run();
    $fdisplay(log_file, "end %0d %0d %0d", cycle, watched_cycles, unknown_cycles);
    $fclose(log_file);
    $finish;
  endtask

  // outputs, input beats and control checks at every sample point
  function automatic void monitor();
    if (released) begin
      watched_cycles++;
      if ($isunknown(controls)) begin
        unknown_cycles++;
        $error("cycle %0d: control outputs %b not known after reset", cycle, controls);
      end
      if (i_rst_n === 1'b1 && i_x_valid === 1'b1) begin
        $fdisplay(log_file, "in %0d x %h %h", cycle, i_x_sym_i, i_x_sym_q);
      end
      if (i_rst_n === 1'b1 && i_y_valid === 1'b1) begin
        $fdisplay(log_file, "in %0d y %h %h", cycle, i_y_sym_i, i_y_sym_q);
      end
      if (o_x_valid === 1'b1) begin
        out_count_x++;
        $fdisplay(log_file, "out %0d x %h %h %h %h %h", cycle, o_x_epoch, o_x_sym_i, o_x_sym_q,
                  o_x_dec, o_x_phase);
      end
      if (o_y_valid === 1'b1) begin
        out_count_y++;
        $fdisplay(log_file, "out %0d y %h %h %h %h %h", cycle, o_y_epoch, o_y_sym_i, o_y_sym_q,
                  o_y_dec, o_y_phase);
      end
    end
  endfunction

  initial begin
    string stimulus_path;
    string log_path;
    string line;
    string operation;
    int stimulus_file;
    int fields;
    int count;
    int x_target;
    int y_target;
    int limit;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
    logic x_valid;
    logic y_valid;
    sym_lanes_t x_sym_i;
    sym_lanes_t x_sym_q;
    sym_lanes_t y_sym_i;
    sym_lanes_t y_sym_q;

    if (!$value$plusargs("stimulus=%s", stimulus_path)) begin
      $fatal(1, "no +stimulus=FILE");
    end
    if (!$value$plusargs("log=%s", log_path)) begin
      $fatal(1, "no +log=FILE");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = DEFAULT_MAX_CYCLES;
    end
    stimulus_file = $fopen(stimulus_path, "r");
    if (stimulus_file == 0) begin
      $fatal(1, "cannot read %s", stimulus_path);
    end
    log_file = $fopen(log_path, "w");
    if (log_file == 0) begin
      $fatal(1, "cannot write %s", log_path);
    end

    // reset from the first cycle, with the design from x
    i_rst_n = 0;
    drive_idle();
    apb_idle();
    #1ps;
    $fdisplay(log_file, "start %b", controls);

    forever begin
      if ($fgets(line, stimulus_file) == 0) begin
        break;
      end
      operation = "";
      fields = $sscanf(line, "%s", operation);
      if (fields < 1 || operation.len() == 0 || operation[0] == "#") begin
        continue;
      end

      case (operation)
        "reset": begin
          if ($sscanf(line, "%s %d", operation, count) != 2) begin
            $fatal(1, "unparsed stimulus line: %s", line);
          end
          for (int i = 0; i < count; i++) begin
            next_cycle();
            i_rst_n = 0;
            drive_idle();
            apb_idle();
          end
          next_cycle();
          i_rst_n  = 1;
          released = 1;
          $fdisplay(log_file, "release %0d", cycle);

          // the first cycle after reset stays open for the next line
          slot_used = 0;
        end
        "read": begin
          if ($sscanf(line, "%s %h", operation, addr) != 2) begin
            $fatal(1, "unparsed stimulus line: %s", line);
          end
          apb_transfer(0, addr, '0);
        end
        "write": begin
          if ($sscanf(line, "%s %h %h", operation, addr, data) != 3) begin
            $fatal(1, "unparsed stimulus line: %s", line);
          end
          apb_transfer(1, addr, data);
        end
        "beat": begin
          fields = $sscanf(
              line,
              "%s %b %h %h %b %h %h",
              operation,
              x_valid,
              x_sym_i,
              x_sym_q,
              y_valid,
              y_sym_i,
              y_sym_q
          );
          if (fields != 7) begin
            $fatal(1, "unparsed stimulus line: %s", line);
          end
          next_cycle();
          end_transfer();
          i_x_valid = x_valid;
          i_x_sym_i = x_sym_i;
          i_x_sym_q = x_sym_q;
          i_y_valid = y_valid;
          i_y_sym_i = y_sym_i;
          i_y_sym_q = y_sym_q;
        end
        "idle": begin
          if ($sscanf(line, "%s %d", operation, count) != 2) begin
            $fatal(1, "unparsed stimulus line: %s", line);
          end
          for (int i = 0; i < count; i++) begin
            next_cycle();
            end_transfer();
            drive_idle();
          end
        end
        "wait_out": begin
          fields = $sscanf(line, "%s %d %d %d", operation, x_target, y_target, limit);
          if (fields != 4) begin
            $fatal(1, "unparsed stimulus line: %s", line);
          end
          limit += cycle;
          while (out_count_x < x_target || out_count_y < y_target) begin
            next_cycle();
            end_transfer();
            drive_idle();
            @(sample);
            if (cycle > limit) begin
              $error("cycle %0d: %0d and %0d beats out, waited for %0d and %0d", cycle,
                     out_count_x, out_count_y, x_target, y_target);
              finish_run();
            end
          end
        end
        "end": begin
          next_cycle();
          end_transfer();
          drive_idle();
          @(sample);
          finish_run();
        end
        default: begin
          $fatal(1, "unknown stimulus line: %s", line);
        end
      endcase
    end
    $error("stimulus ended without an end line");
    finish_run();
  end

  always @(posedge i_clk) begin
    if (cycle > max_cycles) begin
      $error("watchdog: %0d cycles", max_cycles);
      finish_run();
    end
  end

endmodule
