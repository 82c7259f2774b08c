// RAM mapping testbench

module dof_ram_map_tb;

  localparam int unsigned SP_CASES = 6;
  localparam int unsigned RF_CASES = 5;
  localparam int unsigned SP_DEPTH[SP_CASES] = '{100, 256, 1000, 3072, 12288, 96};
  localparam int unsigned SP_WIDTH[SP_CASES] = '{20, 32, 70, 48, 72, 512};
  localparam int unsigned RF_DEPTH[RF_CASES] = '{16, 128, 200, 64, 32};
  localparam int unsigned RF_WIDTH[RF_CASES] = '{40, 156, 129, 64, 130};

  logic clk = 1'b0;
  logic [SP_CASES-1:0] sp_done;
  logic [RF_CASES-1:0] rf_done;
  int unsigned sp_errors[SP_CASES];
  int unsigned rf_errors[RF_CASES];

  always #5 clk = ~clk;

  for (genvar index = 0; index < SP_CASES; index++) begin : g_sp
    dof_ram_map_sp #(
        .DEPTH(SP_DEPTH[index]),
        .WIDTH(SP_WIDTH[index])
    ) u_check (
        .clk   (clk),
        .done  (sp_done[index]),
        .errors(sp_errors[index])
    );
  end

  for (genvar index = 0; index < RF_CASES; index++) begin : g_rf
    dof_ram_map_rf #(
        .DEPTH(RF_DEPTH[index]),
        .WIDTH(RF_WIDTH[index])
    ) u_check (
        .clk   (clk),
        .done  (rf_done[index]),
        .errors(rf_errors[index])
    );
  end

  // Wait for every case and count the results
  initial begin
    int unsigned passed = 0;
    int unsigned failed = 0;
    wait (&sp_done && &rf_done);
    for (int index = 0; index < SP_CASES; index++) begin
      $display("ram map: sp %0dx%0d, %0d errors", SP_DEPTH[index], SP_WIDTH[index],
               sp_errors[index]);
      if (sp_errors[index] == 0) passed++;
      else failed++;
    end
    for (int index = 0; index < RF_CASES; index++) begin
      $display("ram map: rf %0dx%0d, %0d errors", RF_DEPTH[index], RF_WIDTH[index],
               rf_errors[index]);
      if (rf_errors[index] == 0) passed++;
      else failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
