// Pass control from dof_lvl to the solver path

interface dof_pass_if (
    input logic clk,
    input logic rst_n
);
  import dof_pkg::*;

  // Pass start pulse; pass and desc are stable until the pass ends
  logic                   start;
  pass_t                  pass;
  tile_desc_t             desc;

  // End-of-pass update sums from the SOR cascade
  logic                   sum_valid;
  logic       [SUM_W-1:0] sum3;
  logic       [SUM_W-1:0] sum7;
  logic                   sat_any;

  // The sink of stage 7 has written the pass's last row: the record former on L0, the coarse
  // flow array writer on L1 and L2
  logic                   sink_done;
  logic                   coarse_done;

  // Prior residual sum of a measurement pass
  logic                   meas_valid;
  logic       [SUM_W-1:0] meas_sum;

  modport ctrl(
      output start,
      output pass,
      output desc,
      input sum_valid,
      input sum3,
      input sum7,
      input sat_any,
      input sink_done,
      input coarse_done,
      input meas_valid,
      input meas_sum
  );
  modport unit(input start, input pass, input desc);
  modport sor(
      input start,
      input pass,
      input desc,
      output sum_valid,
      output sum3,
      output sum7,
      output sat_any,
      output meas_valid,
      output meas_sum
  );
  modport sink(input start, input pass, input desc, output sink_done);
  modport coarse(input start, input pass, input desc, output coarse_done);
endinterface
