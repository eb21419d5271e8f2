// class fields are read through handles, which the unused check does not follow
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package wr_engine_tb_pkg;

  localparam int unsigned MaxBeats = 4;

  class wr_burst;
    longint unsigned         addr;
    int                      len;
    int                      region;
    int                      client;
    bit                      in_region;
    bit                      record;
    longint unsigned         first_cycle;
    longint unsigned         last_cycle;
    bit              [511:0] data      [MaxBeats];
    bit              [ 63:0] strb      [MaxBeats];
  endclass

  // memory model entries
  typedef struct {
    longint unsigned addr;
    int              len;
    int              parts;
    bit [1:0]        resp;
  } aw_entry_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit         last;
  } w_entry_t;

  typedef struct {
    longint unsigned due;
    bit [1:0]        resp;
  } b_entry_t;

endpackage
