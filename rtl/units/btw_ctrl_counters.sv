module btw_ctrl_counters
  import btw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  RxCounters-1:0] rx_a_inc,
    input logic [  RxCounters-1:0] rx_b_inc,
    input logic [ WinCounters-1:0] win_inc,
    input logic [ EccCounters-1:0] ecc_inc,
    input logic [PipeCounters-1:0] pipe_inc,

    input  logic [              6:0] read_index,
    output logic                     read_mapped,
    output logic [HostDataWidth-1:0] read_value
);

  // counter i sits at group i / 16, member i % 16
  localparam int Groups = 5;
  localparam int GroupSize = 16;
  localparam int GroupCounters[Groups] = '{
      RxCounters,
      RxCounters,
      WinCounters,
      EccCounters,
      PipeCounters
  };

  logic [Groups-1:0][GroupSize-1:0] inc;
  logic [HostDataWidth-1:0] value[Groups][GroupSize];

  assign inc[0] = GroupSize'(rx_a_inc);
  assign inc[1] = GroupSize'(rx_b_inc);
  assign inc[2] = GroupSize'(win_inc);
  assign inc[3] = GroupSize'(ecc_inc);
  assign inc[4] = GroupSize'(pipe_inc);

  for (genvar g = 0; g < Groups; g++) begin : g_group
    for (genvar m = 0; m < GroupSize; m++) begin : g_member
      if (m < GroupCounters[g]) begin : g_counter
        always_ff @(posedge clk) begin
          if (!rst_n) value[g][m] <= '0;
          else if (inc[g][m]) value[g][m] <= value[g][m] + 1'b1;
        end
      end else begin : g_gap
        assign value[g][m] = '0;
      end
    end
  end

  // read port
  logic [2:0] group;
  logic [3:0] member;

  assign group  = read_index[6:4];
  assign member = read_index[3:0];

  always_comb begin
    read_mapped = 1'b0;
    read_value  = '0;
    for (int g = 0; g < Groups; g++) begin
      if (int'(group) == g && int'(member) < GroupCounters[g]) begin
        read_mapped = 1'b1;
        read_value  = value[g][member];
      end
    end
  end

endmodule
