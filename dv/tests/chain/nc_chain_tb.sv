`ifndef NC_LANES
`define NC_LANES 128
`endif

module nc_chain_tb #(
    parameter  int LANES   = `NC_LANES,
    localparam int SYM_W   = 9,
    localparam int DEC_W   = 8,
    localparam int ANGLE_W = 12,
    localparam int EPOCH_W = 8
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_eq_psel,
    input  logic                     i_eq_penable,
    input  logic                     i_eq_pwrite,
    input  logic [             11:0] i_eq_paddr,
    input  logic [             31:0] i_eq_pwdata,
    input  logic [              3:0] i_eq_pstrb,
    input  logic [              2:0] i_eq_pprot,
    output logic                     o_eq_pready,
    output logic [             31:0] o_eq_prdata,
    output logic                     o_eq_pslverr,
    input  logic                     i_nc_psel,
    input  logic                     i_nc_penable,
    input  logic                     i_nc_pwrite,
    input  logic [             11:0] i_nc_paddr,
    input  logic [             31:0] i_nc_pwdata,
    input  logic [              3:0] i_nc_pstrb,
    input  logic [              2:0] i_nc_pprot,
    output logic                     o_nc_pready,
    output logic [             31:0] o_nc_prdata,
    output logic                     o_nc_pslverr,
    input  logic                     i_valid,
    input  logic [2*LANES*SYM_W-1:0] i_x_smp_i,
    input  logic [2*LANES*SYM_W-1:0] i_x_smp_q,
    input  logic [2*LANES*SYM_W-1:0] i_y_smp_i,
    input  logic [2*LANES*SYM_W-1:0] i_y_smp_q,
    output logic                     o_eq_valid,
    output logic [  LANES*SYM_W-1:0] o_eq_x_sym_i,
    output logic [  LANES*SYM_W-1:0] o_eq_x_sym_q,
    output logic [  LANES*SYM_W-1:0] o_eq_y_sym_i,
    output logic [  LANES*SYM_W-1:0] o_eq_y_sym_q,
    output logic                     o_x_valid,
    output logic [  LANES*SYM_W-1:0] o_x_sym_i,
    output logic [  LANES*SYM_W-1:0] o_x_sym_q,
    output logic [  LANES*DEC_W-1:0] o_x_dec,
    output logic [LANES*ANGLE_W-1:0] o_x_phase,
    output logic [      EPOCH_W-1:0] o_x_epoch,
    output logic                     o_y_valid,
    output logic [  LANES*SYM_W-1:0] o_y_sym_i,
    output logic [  LANES*SYM_W-1:0] o_y_sym_q,
    output logic [  LANES*DEC_W-1:0] o_y_dec,
    output logic [LANES*ANGLE_W-1:0] o_y_phase,
    output logic [      EPOCH_W-1:0] o_y_epoch
);

  nc_eq_top u_eq (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_psel   (i_eq_psel),
      .i_penable(i_eq_penable),
      .i_pwrite (i_eq_pwrite),
      .i_paddr  (i_eq_paddr),
      .i_pwdata (i_eq_pwdata),
      .i_pstrb  (i_eq_pstrb),
      .i_pprot  (i_eq_pprot),
      .o_pready (o_eq_pready),
      .o_prdata (o_eq_prdata),
      .o_pslverr(o_eq_pslverr),
      .i_valid  (i_valid),
      .i_x_smp_i(i_x_smp_i),
      .i_x_smp_q(i_x_smp_q),
      .i_y_smp_i(i_y_smp_i),
      .i_y_smp_q(i_y_smp_q),
      .o_valid  (o_eq_valid),
      .o_x_sym_i(o_eq_x_sym_i),
      .o_x_sym_q(o_eq_x_sym_q),
      .o_y_sym_i(o_eq_y_sym_i),
      .o_y_sym_q(o_eq_y_sym_q)
  );

  // one valid feeds both polarizations
  nc_top u_cpr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_psel   (i_nc_psel),
      .i_penable(i_nc_penable),
      .i_pwrite (i_nc_pwrite),
      .i_paddr  (i_nc_paddr),
      .i_pwdata (i_nc_pwdata),
      .i_pstrb  (i_nc_pstrb),
      .i_pprot  (i_nc_pprot),
      .o_pready (o_nc_pready),
      .o_prdata (o_nc_prdata),
      .o_pslverr(o_nc_pslverr),
      .i_x_valid(o_eq_valid),
      .i_x_sym_i(o_eq_x_sym_i),
      .i_x_sym_q(o_eq_x_sym_q),
      .i_y_valid(o_eq_valid),
      .i_y_sym_i(o_eq_y_sym_i),
      .i_y_sym_q(o_eq_y_sym_q),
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

  // both polarizations see the same valid, so they leave together
  a_pols_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_x_valid == o_y_valid)
  else $error("o_x_valid and o_y_valid differ");

endmodule
