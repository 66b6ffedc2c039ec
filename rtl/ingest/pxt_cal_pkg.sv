// Calibration fetch constants

package pxt_cal_pkg;

  import pxt_pkg::*;

  // Map rows: four 16-bit values a 64-bit word, window start anywhere in a word
  localparam int unsigned MapLanes = 4;
  localparam int unsigned LaneW = 2;
  localparam int unsigned RowWords = (MaxWidth + 2 * (MapLanes - 1)) / MapLanes;
  localparam int unsigned RamWords = 128;
  localparam int unsigned WordIdxW = 8;
  localparam int unsigned MaskBits = RowWords * MapLanes;
  localparam int unsigned MaskIdxW = $clog2(MaskBits);

  // Bursts end at 128-byte boundaries, so at most 16 beats and never across 4 KB
  localparam int unsigned BurstLenW = 5;
  localparam int unsigned MaxOutstanding = 8;

  // Register and sensor coordinate widths
  localparam int unsigned StrideW = 16;
  localparam int unsigned ListCountW = 16;
  localparam int unsigned CoordW = 16;

endpackage
