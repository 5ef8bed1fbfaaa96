module nc_ram_1r1w #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 32,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,

    // write port
    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [ WIDTH-1:0] i_wr_data,

    // read port, data one cycle after the address
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef NC_ASAP7_MACROS
  localparam int MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif
  localparam int ADDR_WORDS = 2 ** ADDR_W;

  // A write past the last word is dropped and a read past it returns zero, so
  // that the simulator and the netlist agree at every address of the port.
  logic wr_in_range;

  assign wr_in_range = 32'(i_wr_addr) < DEPTH;

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_WIDTH = 64;
    localparam int MACRO_DEPTH = 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLS * MACRO_WIDTH;

    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [MACRO_ADDR_W-1:0] wr_addr_low;
    logic [MACRO_ADDR_W-1:0] rd_addr_low;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_r;
    logic rd_in_range;
    logic rd_in_range_r;
    logic [2**ROW_W-1:0][PAD_WIDTH-1:0] rd_data_rows;

    // address split into macro row and word
    assign wr_data_pad = PAD_WIDTH'(i_wr_data);
    assign wr_addr_low = MACRO_ADDR_W'(i_wr_addr);
    assign rd_addr_low = MACRO_ADDR_W'(i_rd_addr);
    assign rd_in_range = 32'(i_rd_addr) < DEPTH;
    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(i_wr_addr >> MACRO_ADDR_W);
      assign rd_row = ROW_W'(i_rd_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r      <= rd_row;
        rd_in_range_r <= rd_in_range;
      end
    end

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (i_rd_en && rd_in_range && (rd_row == ROW_W'(row))),
            .raddr_in (rd_addr_low),
            .rdata_out(rd_data_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (i_clk),
            .wen_in   (i_wr_en && wr_in_range && (wr_row == ROW_W'(row))),
            .waddr_in (wr_addr_low),
            .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    // rows past the last macro row
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_empty_row
      assign rd_data_rows[row] = '0;
    end

    assign o_rd_data = rd_in_range_r ? WIDTH'(rd_data_rows[rd_row_r]) : '0;

  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [ADDR_WORDS-1:0][WIDTH-1:0] rd_words;
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en && wr_in_range) begin
        mem[i_wr_addr] <= i_wr_data;
      end
    end

    // words padded to the full address range
    for (genvar word = 0; word < ADDR_WORDS; word++) begin : g_word
      if (word < DEPTH) begin : g_stored
        assign rd_words[word] = mem[word];
      end else begin : g_past_end
        assign rd_words[word] = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= rd_words[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

`ifndef SYNTHESIS
  // the wrapper has no reset, so the checks wait for known enables
  logic enables_known;

  assign enables_known = !$isunknown({i_wr_en, i_rd_en});

  // a read of the word being written is undefined in the macros
  a_no_collision :
  assert property (@(posedge i_clk)
      enables_known && i_wr_en && i_rd_en |-> (i_wr_addr != i_rd_addr));
  a_wr_addr_range :
  assert property (@(posedge i_clk) enables_known && i_wr_en |-> (32'(i_wr_addr) < DEPTH));
  a_rd_addr_range :
  assert property (@(posedge i_clk) enables_known && i_rd_en |-> (32'(i_rd_addr) < DEPTH));
`endif
endmodule
