// Backdoor writes into the route RAM wrappers

interface mzp_top_backdoor_if (
    input logic clk
);

  localparam int unsigned NUM_RAMS = 9;

  // Order of the RAMs: IPv4 root, IPv6 root, node banks 0 to 5, results
  logic [NUM_RAMS-1:0] active;
  logic [NUM_RAMS-1:0] valid;
  logic [31:0]         addr [NUM_RAMS];
  logic [63:0]         data [NUM_RAMS];

  initial begin
    active = '0;
    valid  = '0;
    foreach (addr[i]) begin
      addr[i] = '0;
      data[i] = '0;
    end
  end

endinterface
