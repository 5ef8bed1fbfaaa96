module nc_cd_fft
  import nc_cd_pkg::*;
#(
    parameter bit INVERSE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_valid,
    input cd_cplx_t [CD_FFT_N-1:0] i_data,

    output logic                    o_valid,
    output cd_cplx_t [CD_FFT_N-1:0] o_data,
    output logic                    o_sat
);

  // column c reads index c and writes index c+1
  logic [CD_FFT_L:0] column_valid;
  logic [CD_FFT_L:0] column_sat;
  cd_cplx_t [CD_FFT_L:0][CD_FFT_N-1:0] column_data;

  assign column_valid[0] = i_valid;
  assign column_sat[0]   = 1'b0;
  assign column_data[0]  = i_data;

  for (genvar c = 0; c < CD_FFT_L; c++) begin : g_column
    nc_cd_fft_stage #(
        .INVERSE(INVERSE),
        .COLUMN (c)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(column_valid[c]),
        .i_sat  (column_sat[c]),
        .i_data (column_data[c]),
        .o_valid(column_valid[c+1]),
        .o_sat  (column_sat[c+1]),
        .o_data (column_data[c+1])
    );
  end

  // the last column holds bin k at position bitrev(k)
  for (genvar k = 0; k < CD_FFT_N; k++) begin : g_bin
    assign o_data[k] = column_data[CD_FFT_L][cd_bitrev(k, CD_FFT_L)];
  end

  assign o_valid = column_valid[CD_FFT_L];
  assign o_sat   = column_sat[CD_FFT_L];

`ifndef SYNTHESIS
  // The latency is checked against a shift register of valid bits, because a
  // $past over CD_FFT_LAT cycles is costly in simulation and lint warns of it.
  logic [CD_FFT_LAT:1] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
    end else begin
      valid_history_r <= CD_FFT_LAT'({valid_history_r, i_valid});
    end
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_history_r[CD_FFT_LAT])
  else $error("valid does not pass the transform in CD_FFT_LAT cycles");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("unknown input valid");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_data))
  else $error("valid frame with unknown samples");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_data, o_sat}))
  else $error("valid frame with unknown bins");
`endif

endmodule
