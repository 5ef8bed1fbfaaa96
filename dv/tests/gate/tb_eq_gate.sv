module tb_eq_gate;

`ifdef NC_LANES
  parameter int LANES = `NC_LANES;
`else
  parameter int LANES = 8;
`endif

  localparam int SAMPLES = 2 * LANES;
  localparam int SYM_W = 9;
  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int STRB_W = 4;
  localparam int DEFAULT_MAX_CYCLES = 20000;

  typedef logic [SAMPLES-1:0][SYM_W-1:0] smp_lanes_t;
  typedef logic [LANES-1:0][SYM_W-1:0] sym_lanes_t;

  logic                  i_clk;
  logic                  i_rst_n;
  logic                  i_psel;
  logic                  i_penable;
  logic                  i_pwrite;
  logic     [ADDR_W-1:0] i_paddr;
  logic     [DATA_W-1:0] i_pwdata;
  logic     [STRB_W-1:0] i_pstrb;
  logic     [       2:0] i_pprot;
  logic                  o_pready;
  logic     [DATA_W-1:0] o_prdata;
  logic                  o_pslverr;
  logic                  i_valid;
  smp_lanes_t            i_x_smp_i;
  smp_lanes_t            i_x_smp_q;
  smp_lanes_t            i_y_smp_i;
  smp_lanes_t            i_y_smp_q;
  logic                  o_valid;
  sym_lanes_t            o_x_sym_i;
  sym_lanes_t            o_x_sym_q;
  sym_lanes_t            o_y_sym_i;
  sym_lanes_t            o_y_sym_q;

  nc_eq_top u_dut (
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
      .i_valid  (i_valid),
      .i_x_smp_i(i_x_smp_i),
      .i_x_smp_q(i_x_smp_q),
      .i_y_smp_i(i_y_smp_i),
      .i_y_smp_q(i_y_smp_q),
      .o_valid  (o_valid),
      .o_x_sym_i(o_x_sym_i),
      .o_x_sym_q(o_x_sym_q),
      .o_y_sym_i(o_y_sym_i),
      .o_y_sym_q(o_y_sym_q)
  );

  int cycle;
  int max_cycles;
  int log_file;
  bit slot_used;

  wire [2:0] controls = {o_valid, o_pready, o_pslverr};

  // 480 MHz clock, outputs logged just before each rising edge
  initial begin
    i_clk = 0;
    forever begin
      #1041ps;
      $fdisplay(log_file, "o %0d %b %b %h %h %h %h %h", cycle, i_rst_n, controls, o_prdata, o_x_sym_i,
                o_x_sym_q, o_y_sym_i, o_y_sym_q);
      #1ps;
      i_clk = 1;
      cycle++;
      #1041ps;
      i_clk = 0;
    end
  end

  // inputs change at time 0 for cycle 0 and at the falling edge of every later cycle
  task automatic next_cycle();
    if (!slot_used) begin
      slot_used = 1;
    end else begin
      @(negedge i_clk);
    end
  endtask

  task automatic drive_idle();
    i_valid   = 0;
    i_x_smp_i = '0;
    i_x_smp_q = '0;
    i_y_smp_i = '0;
    i_y_smp_q = '0;
    i_psel    = 0;
    i_penable = 0;
    i_pwrite  = 0;
    i_paddr   = '0;
    i_pwdata  = '0;
    i_pstrb   = '0;
    i_pprot   = '0;
  endtask

  task automatic finish_run();
    $fdisplay(log_file, "end %0d", cycle);
    $fclose(log_file);
    $finish;
  endtask

  initial begin
    string stimulus_path;
    string log_path;
    string line;
    string operation;
    int stimulus_file;
    int fields;
    int count;
    logic valid;
    smp_lanes_t x_smp_i;
    smp_lanes_t x_smp_q;
    smp_lanes_t y_smp_i;
    smp_lanes_t y_smp_q;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ADDR_W-1:0] paddr;
    logic [DATA_W-1:0] pwdata;
    logic [STRB_W-1:0] pstrb;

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

    // the design starts from x, with reset low from the first cycle
    i_rst_n = 0;
    drive_idle();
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
          end
        end
        "c": begin
          fields = $sscanf(
              line,
              "%s %b %h %h %h %h %b %b %b %h %h %h",
              operation,
              valid,
              x_smp_i,
              x_smp_q,
              y_smp_i,
              y_smp_q,
              psel,
              penable,
              pwrite,
              paddr,
              pwdata,
              pstrb
          );
          if (fields != 12) begin
            $fatal(1, "unparsed stimulus line: %s", line);
          end
          next_cycle();
          i_rst_n   = 1;
          i_valid   = valid;
          i_x_smp_i = x_smp_i;
          i_x_smp_q = x_smp_q;
          i_y_smp_i = y_smp_i;
          i_y_smp_q = y_smp_q;
          i_psel    = psel;
          i_penable = penable;
          i_pwrite  = pwrite;
          i_paddr   = paddr;
          i_pwdata  = pwdata;
          i_pstrb   = pstrb;
        end
        "end": begin
          next_cycle();
          drive_idle();
          @(posedge i_clk);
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
