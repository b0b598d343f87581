module btw_ctrl_cmdq
  import btw_pkg::*;
#(
    localparam int CountWidth = $clog2(CmdQueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                                     push,
    input  logic [           7:0]                    push_op,
    input  logic [   CmdArgs-1:0][HostDataWidth-1:0] push_args,
    output logic                                     full,
    output logic [CountWidth-1:0]                    count,

    input logic kill,
    input logic head_busy,
    input logic pop,

    output logic                                  head_valid,
    output logic [        7:0]                    head_op,
    output logic [CmdArgs-1:0][HostDataWidth-1:0] head_args
);

  localparam int ArgSlotWidth = $clog2(CmdQueueDepth);
  localparam logic [7:0] CmdArm = 8'h0E;
  localparam logic [CountWidth-1:0] Capacity = CmdQueueDepth[CountWidth-1:0];

  // The queue order is a compacting list of op codes and slot numbers, and
  // the arguments stay in their slot. A kill can then remove queued arms
  // anywhere in the list without moving the 256-bit argument words.
  logic [CmdQueueDepth-1:0] entry_valid;
  logic [7:0] entry_op[CmdQueueDepth];
  logic [ArgSlotWidth-1:0] entry_slot[CmdQueueDepth];
  logic [CmdArgs-1:0][HostDataWidth-1:0] slot_args[CmdQueueDepth];
  logic [CmdQueueDepth-1:0] slot_used;

  // entries that stay
  logic [CmdQueueDepth-1:0] keep;
  logic [CountWidth-1:0] rank[CmdQueueDepth];
  logic [CountWidth-1:0] kept;

  always_comb begin
    for (int i = 0; i < CmdQueueDepth; i++) begin
      keep[i] = entry_valid[i];
      if (i == 0 && pop) keep[i] = 1'b0;
      if (kill && entry_op[i] == CmdArm && !(i == 0 && head_busy)) keep[i] = 1'b0;
    end
    kept = '0;
    for (int i = 0; i < CmdQueueDepth; i++) begin
      rank[i] = kept;
      kept = kept + CountWidth'(keep[i]);
    end
  end

  // free slot for a push
  logic [ArgSlotWidth-1:0] free_slot;
  logic free_found;

  always_comb begin
    free_slot  = '0;
    free_found = 1'b0;
    for (int s = 0; s < CmdQueueDepth; s++) begin
      if (!free_found && !slot_used[s]) begin
        free_slot  = s[ArgSlotWidth-1:0];
        free_found = 1'b1;
      end
    end
  end

  // compacted list
  logic [CmdQueueDepth-1:0] next_valid;
  logic [7:0] next_op[CmdQueueDepth];
  logic [ArgSlotWidth-1:0] next_slot[CmdQueueDepth];
  logic [CmdQueueDepth-1:0] next_used;

  always_comb begin
    next_used = '0;
    for (int j = 0; j < CmdQueueDepth; j++) begin
      next_valid[j] = 1'b0;
      next_op[j] = '0;
      next_slot[j] = '0;
      for (int i = 0; i < CmdQueueDepth; i++) begin
        if (keep[i] && rank[i] == j[CountWidth-1:0]) begin
          next_valid[j] = 1'b1;
          next_op[j] = entry_op[i];
          next_slot[j] = entry_slot[i];
        end
      end
      if (push && kept == j[CountWidth-1:0]) begin
        next_valid[j] = 1'b1;
        next_op[j] = push_op;
        next_slot[j] = free_slot;
      end
      if (next_valid[j]) next_used[next_slot[j]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      slot_used   <= '0;
      count       <= '0;
      for (int i = 0; i < CmdQueueDepth; i++) begin
        entry_op[i]   <= '0;
        entry_slot[i] <= '0;
      end
    end else begin
      entry_valid <= next_valid;
      slot_used   <= next_used;
      count       <= kept + CountWidth'(push);
      for (int i = 0; i < CmdQueueDepth; i++) begin
        entry_op[i]   <= next_op[i];
        entry_slot[i] <= next_slot[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) slot_args[free_slot] <= push_args;
  end

  assign full = count == Capacity;
  assign head_valid = entry_valid[0];
  assign head_op = entry_op[0];
  assign head_args = slot_args[entry_slot[0]];

endmodule
