// Included inside a module body after flo_defs.vh. Destination and class of
// every queue index as constant tables, because the class count need not be a
// power of two and a divide on signals is not wanted.

// verilator lint_off UNUSEDPARAM

function [QUEUES*CTL_DEST_W-1:0] queue_dest_table;
  input integer unused;
  integer q;
  integer b;
  begin
    queue_dest_table = {(QUEUES * CTL_DEST_W) {1'b0}};
    for (q = 0; q < UC_QUEUES; q = q + 1) begin
      for (b = 0; b < CTL_DEST_W; b = b + 1) begin
        queue_dest_table[q*CTL_DEST_W+b] = ((q / CLASSES) >> b) % 2 != 0;
      end
    end
  end
endfunction

function [QUEUES*CTL_CLASS_W-1:0] queue_class_table;
  input integer unused;
  integer q;
  integer b;
  begin
    queue_class_table = {(QUEUES * CTL_CLASS_W) {1'b0}};
    for (q = 0; q < QUEUES; q = q + 1) begin
      for (b = 0; b < CTL_CLASS_W; b = b + 1) begin
        queue_class_table[q*CTL_CLASS_W+b] = ((q % CLASSES) >> b) % 2 != 0;
      end
    end
  end
endfunction

localparam [QUEUES*CTL_DEST_W-1:0] QUEUE_DEST = queue_dest_table(0);
localparam [QUEUES*CTL_CLASS_W-1:0] QUEUE_CLASS = queue_class_table(0);
localparam integer UC_QUEUES_INT = UC_QUEUES;
localparam [QUEUE_W-1:0] FIRST_MC_QUEUE = UC_QUEUES_INT[QUEUE_W-1:0];

// verilator lint_on UNUSEDPARAM
