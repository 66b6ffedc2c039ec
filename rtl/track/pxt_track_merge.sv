// New tracks and site reorder

module pxt_track_merge
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           merge_start,
    input  logic             [IonCntW-1:0] merge_survivors,
    input  logic             [IonCntW-1:0] merge_room,
    input  logic             [IonCntW-1:0] merge_ions,
    input  logic             [MaxIons-1:0] merge_ion_used,
    input  pxt_track_pos_t   [MaxIons-1:0] merge_track_pos,
    input  pxt_track_state_t [MaxIons-1:0] merge_track_state,
    input  pxt_track_ion_t   [MaxIons-1:0] merge_ion,
    input  pxt_track_attr_t  [MaxIons-1:0] merge_attr,
    input  logic                           merge_rotating,
    input  pxt_track_pos_t   [MaxIons-1:0] merge_turned,
    output logic                           merge_write,
    output logic             [IonIdxW-1:0] merge_write_idx,
    output pxt_track_pos_t                 merge_write_pos,
    output pxt_track_state_t               merge_write_state,
    output logic                           merge_done,
    output logic             [IonCntW-1:0] merge_held
);

  typedef enum logic [1:0] {
    StIdle,
    StPick,
    StMerge
  } pxt_track_merge_state_e;

  pxt_track_merge_state_e                            state_q;

  logic                   [MaxIons-1:0]              free_q;
  logic                   [MaxIons-1:0]              lowest;
  logic                   [IonIdxW-1:0]              lowest_idx;
  logic                   [MaxIons-1:0][IonIdxW-1:0] fresh_q;
  logic                   [IonCntW-1:0]              fresh_count_q;
  logic                   [IonCntW-1:0]              survivors_q;
  logic                   [IonCntW-1:0]              room_q;
  logic                   [IonCntW-1:0]              old_ptr_q;
  logic                   [IonCntW-1:0]              new_ptr_q;
  logic                   [IonCntW-1:0]              out_ptr_q;
  logic                                              done_q;

  pxt_track_pos_t                                    old_pos;
  pxt_track_state_t                                  old_state;
  logic                   [IonIdxW-1:0]              new_arrival;
  pxt_track_pos_t         [MaxIons-1:0]              start_pos;
  pxt_track_pos_t                                    new_pos;
  logic                                              take_new;
  logic                                              merge_end;

  pxt_track_pos_t                                    write_pos;
  pxt_track_state_t                                  write_state;
  logic                                              write_next;
  logic                                              write_q;
  logic                   [IonIdxW-1:0]              write_idx_q;
  pxt_track_pos_t                                    write_pos_q;
  pxt_track_state_t                                  write_state_q;

  // Lowest unused ion of the frame
  always_comb begin
    logic seen;
    seen = 1'b0;
    lowest = '0;
    lowest_idx = '0;
    for (int unsigned j = 0; j < MaxIons; j++) begin
      if (free_q[j] && !seen) begin
        lowest[j] = 1'b1;
        lowest_idx = IonIdxW'(j);
        seen = 1'b1;
      end
    end
  end

  assign old_pos = merge_track_pos[IonIdxW'(old_ptr_q)];
  assign old_state = merge_track_state[IonIdxW'(old_ptr_q)];
  assign new_arrival = merge_ion[fresh_q[IonIdxW'(new_ptr_q)]].arrival;

  // Pick each ion's start before the index, off the path of the fresh index
  always_comb begin
    for (int unsigned j = 0; j < MaxIons; j++) begin
      if (merge_rotating) begin
        start_pos[j] = merge_turned[j];
      end else begin
        start_pos[j].x = TrackPosW'(merge_ion[j].x);
        start_pos[j].y = TrackPosW'(merge_ion[j].y);
      end
    end
  end

  assign new_pos = start_pos[fresh_q[IonIdxW'(new_ptr_q)]];

  // Take a new track when it lies strictly left of the next survivor
  assign take_new = (old_ptr_q == survivors_q) ||
      ((new_ptr_q != fresh_count_q) && (new_pos.x < old_pos.x));
  assign merge_end = (out_ptr_q == survivors_q + fresh_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= StIdle;
      free_q        <= '0;
      fresh_count_q <= '0;
      survivors_q   <= '0;
      room_q        <= '0;
      old_ptr_q     <= '0;
      new_ptr_q     <= '0;
      out_ptr_q     <= '0;
      done_q        <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (merge_start) begin
            for (int unsigned j = 0; j < MaxIons; j++) begin
              free_q[j] <= !merge_ion_used[j] && (IonCntW'(j) < merge_ions);
            end
            fresh_count_q <= '0;
            survivors_q   <= merge_survivors;
            room_q        <= merge_room;
            old_ptr_q     <= '0;
            new_ptr_q     <= '0;
            out_ptr_q     <= '0;
            state_q       <= StPick;
          end
        end

        StPick: begin
          if (free_q == '0 || fresh_count_q == room_q) begin
            state_q <= StMerge;
          end else begin
            free_q        <= free_q & ~lowest;
            fresh_count_q <= fresh_count_q + 1'b1;
          end
        end

        StMerge: begin
          if (merge_end) begin
            done_q  <= 1'b1;
            state_q <= StIdle;
          end else begin
            out_ptr_q <= out_ptr_q + 1'b1;
            if (take_new) begin
              new_ptr_q <= new_ptr_q + 1'b1;
            end else begin
              old_ptr_q <= old_ptr_q + 1'b1;
            end
          end
        end

        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StPick && free_q != '0 && fresh_count_q != room_q) begin
      fresh_q[IonIdxW'(fresh_count_q)] <= lowest_idx;
    end
  end

  // Register each write into the other bank, because the merge decision and
  // the write decode do not fit one cycle together
  always_comb begin
    write_pos   = old_pos;
    write_state = old_state;
    if (take_new) begin
      write_pos           = new_pos;
      write_state         = '0;
      write_state.species = merge_attr[new_arrival].species;
      write_state.kind    = KindNew;
      write_state.ion     = new_arrival;
    end
  end

  assign write_next = (state_q == StMerge) && !merge_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_next;
    end
  end

  always_ff @(posedge clk) begin
    if (write_next) begin
      write_idx_q   <= IonIdxW'(out_ptr_q);
      write_pos_q   <= write_pos;
      write_state_q <= write_state;
    end
  end

  assign merge_write       = write_q;
  assign merge_write_idx   = write_idx_q;
  assign merge_write_pos   = write_pos_q;
  assign merge_write_state = write_state_q;

  assign merge_done        = done_q;
  assign merge_held        = survivors_q + fresh_count_q;

endmodule
