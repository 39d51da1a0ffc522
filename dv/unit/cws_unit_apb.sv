// APB4 requester of the register-block testbenches
// A transfer starts in the middle of a cycle. The access phase follows in
// the next, and the testbench checks the response 1 later, before the edge
// that completes it.

interface cws_unit_apb (
    input logic i_clk
);
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  task automatic idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
  endtask

  // Setup phase, then the access phase up to its check
  task automatic start(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                       logic [3:0] strobes);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strobes;
    @(negedge i_clk);
    #1;
    penable = 1'b1;
    #1;
  endtask

  // The access completes at the next edge
  task automatic stop();
    @(negedge i_clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

endinterface
