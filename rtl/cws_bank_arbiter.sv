module cws_bank_arbiter
  import cws_pkg::*;
(
  input  logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0]            i_req,
  input  logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] i_req_row,
  input  logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0]       i_older,
  input  logic [NUM_BANKS-1:0]                                i_drain_urgent,
  output logic [NUM_BANKS-1:0]                                o_read_valid,
  output logic [NUM_BANKS-1:0][ROW_W-1:0]                     o_read_row,
  output logic [NUM_BANKS-1:0][COLL_W-1:0]                    o_read_coll
);

  assign o_read_valid = '0;
  assign o_read_row = '0;
  assign o_read_coll = '0;

endmodule
