// State discriminator definitions

package pxt_state_pkg;

  import pxt_pkg::*;

  // Level pipeline input, one discriminated track
  typedef struct packed {
    logic signed [StateCountW-1:0] count;
    logic signed [StateCountW-1:0] dark;
    logic signed [StateCountW-1:0] bright;
    logic [StateWeightW-1:0]       weight;
    logic [StateRateW-1:0]         rate;
    logic [StateBandW-1:0]         band_low;
    logic [StateBandW-1:0]         band_high;
    logic                          hold;
  } pxt_state_level_in_t;

  // Level pipeline output
  typedef struct packed {
    logic                          bright_state;
    logic signed [StateCountW-1:0] dark;
    logic signed [StateCountW-1:0] bright;
  } pxt_state_level_out_t;

endpackage
