// Parameter set registers

module dof_csr_pset
  import dof_pkg::*;
#(
    localparam int unsigned PAR_REGS = int'(PAR_FB_CONF_CAP[6:2]) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic              write,
    input logic [PSET_W-1:0] write_set,
    input logic [       4:0] write_index,
    input logic [      31:0] write_data,
    input logic [      31:0] write_mask,

    input logic [PSET_W-1:0] read_set,
    input logic [4:0] read_index,
    output logic [31:0] read_data,

    input  logic    [PSET_W-1:0] select_set,
    output params_t              selected
);

  // Implemented bits and reset values of a parameter set
  localparam logic [PAR_REGS-1:0][31:0] PAR_MASK = {
    32'h0000_00FF,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'h0000_000F,
    32'h0000_0F0F,
    32'h0FFF_00FF,
    32'h00FF_FFFF,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'h00FF_FFFF,
    32'h00FF_FFFF,
    32'h0000_0013,
    32'h0000_0FFF,
    32'h00FF_FFFF,
    32'h00FF_FFFF,
    32'h00FF_FFFF,
    32'h0000_0031,
    32'h1FFF_1FFF
  };
  localparam logic [PAR_REGS-1:0][31:0] PAR_RESET = {
    32'h0000_0000,
    32'h0000_0008,
    32'h0000_028F,
    32'h0000_0000,
    32'h0000_0005,
    32'h0000_0008,
    32'h0000_0000,
    32'h0033_0102,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0001_0000,
    32'h0001_0000,
    32'h0000_0003,
    32'h0000_0422,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0030,
    32'h0000_0000
  };

  logic [PSETS-1:0][PAR_REGS-1:0][31:0] sets;

  // Write one register of a set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sets <= {PSETS{PAR_RESET}};
    end else if (write) begin
      sets[write_set][write_index] <= (sets[write_set][write_index] &
          ~(write_mask & PAR_MASK[write_index])) | (write_data & write_mask & PAR_MASK[write_index]);
    end
  end

  assign read_data = sets[read_set][read_index];

  // Unpack the selected set
  function automatic params_t unpack_params(input logic [PAR_REGS-1:0][31:0] regs);
    params_t par;
    par.width         = regs[0][12:0];
    par.height        = regs[0][28:16];
    par.depth12       = regs[1][0];
    par.levels        = regs[1][5:4];
    par.frame_stride  = regs[2][23:0];
    par.mask_stride   = regs[3][23:0];
    par.flow_stride   = regs[4][23:0];
    par.passes_l0     = regs[5][3:0];
    par.passes_l1     = regs[5][7:4];
    par.passes_l2     = regs[5][11:8];
    par.omega         = omega_e'(regs[6][1:0]);
    par.guard_en      = regs[6][4];
    par.alpha_sq      = regs[7][23:0];
    par.lambda_sq     = regs[8][23:0];
    par.stop_thresh   = regs[9][15:0];
    par.div_thresh    = regs[10][15:0];
    par.reject_thresh = regs[11][15:0];
    par.k0            = regs[12][7:0];
    par.k1            = regs[12][15:8];
    par.shift_s       = regs[12][19:16];
    par.shift_t       = regs[12][23:20];
    par.sat8          = regs[13][7:0];
    par.sat12         = regs[13][27:16];
    par.conf_gshift   = regs[14][3:0];
    par.conf_rshift   = regs[14][11:8];
    par.stats_shift   = regs[15][3:0];
    par.wtimeout      = regs[16];
    par.fb_alpha      = regs[17][15:0];
    par.fb_beta       = regs[18][15:0];
    par.fb_conf_cap   = regs[19][7:0];
    return par;
  endfunction

  assign selected = unpack_params(sets[select_set]);

endmodule
