// Ingest and calibration fetch types

package pxt_ingest_pkg;

  import pxt_pkg::*;

  // Calibration of the next pixel of a frame with maps
  typedef struct packed {
    logic             frame_first;
    logic             row_first;
    logic             row_error;
    logic             list;
    logic             bad;
    logic [PixW-1:0]  offset;
    logic [GainW-1:0] gain;
  } pxt_cal_pix_t;

  // Beat fields that travel beside the conversion to the frame store
  typedef struct packed {
    logic          abort_frame;
    logic          sof;
    logic          eol;
    logic          eof;
    logic [XW-1:0] x;
    logic [YW-1:0] y;
    logic          list;
    logic          bad;
    logic          cal_error;
  } pxt_ingest_side_t;

endpackage
