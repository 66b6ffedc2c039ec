// APB register file

module pxt_regs
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    // Protection is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    output logic                                      regs_all_enable,
    output pxt_cfg_t                                  regs_ingest_cfg,
    output logic                                      regs_ingest_commit_pending,
    input  logic                                      ingest_regs_capture,
    input  logic                                      ingest_regs_frame_active,
    input  logic                                      ingest_regs_frame_held,
    input  logic                                      ingest_regs_frame_start,
    input  logic                                      ingest_regs_frame_set,
    output pxt_live_t                                 regs_all_live,
    output logic           [ AxiAddrW-1:0]            regs_cal_offset_base,
    output logic           [ AxiAddrW-1:0]            regs_cal_gain_base,
    output logic           [         15:0]            regs_cal_stride,
    output logic           [ AxiAddrW-1:0]            regs_cal_bad_base,
    output logic           [         15:0]            regs_cal_bad_count,
    output logic                                      regs_match_tmpl_valid,
    input  logic                                      match_regs_tmpl_ready,
    output pxt_tmpl_req_t                             regs_match_tmpl_req,
    input  logic                                      match_regs_tmpl_rvalid,
    input  logic           [TmplCoefW-1:0]            match_regs_tmpl_rdata,
    input  logic                                      match_regs_frame_done,
    input  logic                                      match_regs_frame_set,
    output logic           [  MaxIons-1:0][CostW-1:0] regs_track_gate,
    output logic           [ AxiAddrW-1:0]            regs_result_ring_base,
    output logic           [ SlotIdxW-1:0]            regs_result_ring_slots,
    output logic           [ SlotIdxW-1:0]            regs_result_ring_tail,
    output logic                                      regs_result_ring_clear,
    input  logic           [ SlotIdxW-1:0]            result_regs_ring_head,
    output logic                                      regs_state_level_req,
    output logic           [  IonIdxW+1:0]            regs_state_level_addr,
    input  logic                                      state_regs_level_ack,
    input  logic           [ ApbDataW-1:0]            state_regs_level_data,
    input  logic           [   AngleW-1:0]            track_regs_rot_angle,
    input  logic signed    [   AngleW-1:0]            track_regs_rot_rate,
    input  pxt_count_inc_t                            all_regs_count,
    output logic                                      irq
);

  // Register offsets
  localparam logic [ApbAddrW-1:0] AddrId = 16'h0000;
  localparam logic [ApbAddrW-1:0] AddrVersion = 16'h0004;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 16'h0008;
  localparam logic [ApbAddrW-1:0] AddrStatus = 16'h000C;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 16'h0010;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 16'h0014;
  localparam logic [ApbAddrW-1:0] AddrShMode = 16'h0040;
  localparam logic [ApbAddrW-1:0] AddrShTmpl = 16'h0044;
  localparam logic [ApbAddrW-1:0] AddrShPsf = 16'h0048;
  localparam logic [ApbAddrW-1:0] AddrShWinOrigin = 16'h004C;
  localparam logic [ApbAddrW-1:0] AddrShWinSize = 16'h0050;
  localparam logic [ApbAddrW-1:0] AddrShRotCenterX = 16'h0054;
  localparam logic [ApbAddrW-1:0] AddrShRotCenterY = 16'h0058;
  localparam logic [ApbAddrW-1:0] AddrShRotStep = 16'h005C;
  localparam logic [ApbAddrW-1:0] AddrActMode = 16'h0060;
  localparam logic [ApbAddrW-1:0] AddrActTmpl = 16'h0064;
  localparam logic [ApbAddrW-1:0] AddrActPsf = 16'h0068;
  localparam logic [ApbAddrW-1:0] AddrActWinOrigin = 16'h006C;
  localparam logic [ApbAddrW-1:0] AddrActWinSize = 16'h0070;
  localparam logic [ApbAddrW-1:0] AddrActRotCenterX = 16'h0074;
  localparam logic [ApbAddrW-1:0] AddrActRotCenterY = 16'h0078;
  localparam logic [ApbAddrW-1:0] AddrActRotStep = 16'h007C;
  localparam logic [ApbAddrW-1:0] AddrCalCtrl = 16'h0080;
  localparam logic [ApbAddrW-1:0] AddrCalOffset = 16'h0084;
  localparam logic [ApbAddrW-1:0] AddrCalGain = 16'h0088;
  localparam logic [ApbAddrW-1:0] AddrDetBox = 16'h008C;
  localparam logic [ApbAddrW-1:0] AddrDetTaps = 16'h0090;
  localparam logic [ApbAddrW-1:0] AddrDetThreshold = 16'h0094;
  localparam logic [ApbAddrW-1:0] AddrMatchThreshold = 16'h0098;
  localparam logic [ApbAddrW-1:0] AddrTrackGain = 16'h009C;
  localparam logic [ApbAddrW-1:0] AddrTrackCoast = 16'h00A0;
  localparam logic [ApbAddrW-1:0] AddrAssignSkip = 16'h00A4;
  localparam logic [ApbAddrW-1:0] AddrAcquire = 16'h00A8;
  localparam logic [ApbAddrW-1:0] AddrReorder = 16'h00AC;
  localparam logic [ApbAddrW-1:0] AddrFitConverge = 16'h00B0;
  localparam logic [ApbAddrW-1:0] AddrCalOffsetBase = 16'h00E0;
  localparam logic [ApbAddrW-1:0] AddrCalGainBase = 16'h00E4;
  localparam logic [ApbAddrW-1:0] AddrCalStride = 16'h00E8;
  localparam logic [ApbAddrW-1:0] AddrCalBadBase = 16'h00EC;
  localparam logic [ApbAddrW-1:0] AddrCalBadCount = 16'h00F0;
  localparam logic [ApbAddrW-1:0] AddrRingBase = 16'h00C0;
  localparam logic [ApbAddrW-1:0] AddrRingSlots = 16'h00C4;
  localparam logic [ApbAddrW-1:0] AddrRingHead = 16'h00C8;
  localparam logic [ApbAddrW-1:0] AddrRingTail = 16'h00CC;
  localparam logic [ApbAddrW-1:0] AddrStateEnable = 16'h0180;
  localparam logic [ApbAddrW-1:0] AddrStateAperture = 16'h0184;
  localparam logic [ApbAddrW-1:0] AddrStateWeight = 16'h0188;
  localparam logic [ApbAddrW-1:0] AddrStateRate = 16'h018C;
  localparam logic [ApbAddrW-1:0] AddrStateDarkFirst = 16'h0190;
  localparam logic [ApbAddrW-1:0] AddrStateBrightFirst = 16'h01A0;
  localparam logic [ApbAddrW-1:0] AddrStateBandFirst = 16'h01B0;
  localparam logic [ApbAddrW-1:0] AddrStateLast = 16'h01BC;
  localparam logic [ApbAddrW-1:0] AddrMotionBaseFirst = 16'h01C0;
  localparam logic [ApbAddrW-1:0] AddrMotionCtrl = 16'h01D0;
  localparam logic [ApbAddrW-1:0] AddrMotionRate = 16'h01D4;
  localparam logic [ApbAddrW-1:0] AddrMotionConverge = 16'h01D8;
  localparam logic [ApbAddrW-1:0] AddrMotionLimitFirst = 16'h01E0;
  localparam logic [ApbAddrW-1:0] AddrRotGain = 16'h01F0;
  localparam logic [ApbAddrW-1:0] AddrRotMin = 16'h01F4;
  localparam logic [ApbAddrW-1:0] AddrRotLimit = 16'h01F8;
  localparam logic [ApbAddrW-1:0] AddrRotResidual = 16'h01FC;
  localparam logic [ApbAddrW-1:0] AddrRotCoast = 16'h0200;
  localparam logic [ApbAddrW-1:0] AddrRotAngle = 16'h0204;
  localparam logic [ApbAddrW-1:0] AddrRotRate = 16'h0208;
  localparam logic [ApbAddrW-1:0] AddrCountFirst = 16'h0100;
  localparam logic [ApbAddrW-1:0] AddrGateFirst = 16'h0400;

  localparam logic [ApbDataW-1:0] IdValue = 32'h5058_5431;
  localparam logic [15:0] VersionMajor = 16'd1;
  localparam logic [15:0] VersionMinor = 16'd3;
  localparam logic [ApbDataW-1:0] VersionValue = {VersionMajor, VersionMinor};
  localparam int unsigned NumCounters = 22;
  localparam int unsigned CountIdxW = $clog2(NumCounters);
  localparam int unsigned GateIdxW = $clog2(MaxIons);
  localparam int unsigned SlotBytesW = $clog2(SlotStrideBytes);
  localparam logic [3:0] StrbAll = 4'hF;
  localparam int unsigned CalAlignW = 3;
  localparam int unsigned StrideW = 16;
  localparam int unsigned ListCountW = 16;

  // Accepted value ranges
  localparam int unsigned MaxFitIters = 4;
  localparam int unsigned MinWidth = 16;
  localparam int unsigned MinHeight = 8;
  localparam int unsigned MinBox = 3;
  localparam int unsigned MaxBox = 15;
  localparam int unsigned MinSlots = 2;
  localparam int unsigned MaxSlots = 65535;
  localparam int unsigned MotionRateField = 4;
  localparam int unsigned MotionEnableLsb = 8;
  localparam int unsigned MinRotTracks = 1;
  localparam int unsigned MinRotCoast = 1;
  localparam int unsigned MaxRotCoast = 15;
  localparam int unsigned ModeFieldW = $bits(pxt_mode_e);

  // Shadow and active sets, without the template set bit
  typedef struct packed {
    pxt_mode_e                            mode;
    logic [IonCntW-1:0]                   ion_count;
    logic [SpeciesCntW-1:0]               species_count;
    logic [MaxSpecies-1:0][TmplSizeW-1:0] tmpl_size;
    logic [MaxSpecies-1:0][PsfWidthW-1:0] psf_width;
    logic [FitIterW-1:0]                  fit_iters;
    logic [OriginW-1:0]                   win_x0;
    logic [OriginW-1:0]                   win_y0;
    logic [WidthW-1:0]                    win_width;
    logic [HeightW-1:0]                   win_height;
    logic [CenterW-1:0]                   rot_center_x;
    logic [CenterW-1:0]                   rot_center_y;
    logic signed [AngleW-1:0]             rot_step;
  } cfg_set_t;

  localparam cfg_set_t CfgReset = '{
      mode: ModeLinear,
      ion_count: IonCntW'(1),
      species_count: SpeciesCntW'(1),
      tmpl_size: 16'h9999,
      psf_width: 32'h1818_1818,
      fit_iters: FitIterW'(1),
      win_x0: '0,
      win_y0: '0,
      win_width: WidthW'(128),
      win_height: HeightW'(64),
      rot_center_x: '0,
      rot_center_y: '0,
      rot_step: '0
  };

  localparam pxt_state_live_t StateReset = '{
      enable: '0,
      aperture: 16'h5555,
      weight: 32'h8080_8080,
      rate: 16'h2222,
      dark: '0,
      bright: {MaxSpecies{StateCountW'(20'h0_0640)}},
      band_low: {MaxSpecies{StateBandW'(16'h0100)}},
      band_high: {MaxSpecies{StateBandW'(16'h3E80)}}
  };

  localparam pxt_motion_live_t MotionReset = '{
      rounds: '0,
      enable: '0,
      base: '0,
      converge: 16'h0040,
      rate: {MaxSpecies{MotionRateW'(3)}},
      limit: {MaxSpecies{MotionLimitW'(15'h0040)}}
  };

  localparam pxt_rot_live_t RotReset = '{
      gain: 8'h20,
      min_tracks: IonCntW'(3),
      limit: 23'h04_0000,
      residual: 16'h0100,
      coast: 4'd3
  };

  localparam pxt_live_t LiveReset = '{
      rot: RotReset,
      motion: MotionReset,
      cal_enable: 1'b0,
      cal_offset: '0,
      cal_gain: 16'h1000,
      box_width: 4'd15,
      gauss_tap: 32'h060F_1B22,
      det_threshold: 24'h00_0400,
      match_threshold: 16'h4000,
      track_alpha: 8'h80,
      track_beta: 8'h40,
      coast_limit: 32'h0303_0303,
      skip_site_cost: 16'h0100,
      skip_ion_cost: 16'h0100,
      acquire_margin: 16'h0800,
      acquire_frames: 4'd3,
      reorder_margin: 16'h0800,
      reorder_frames: 4'd2,
      converge_threshold: 16'h0010,
      state: StateReset
  };

  // Transfer state, decoded in the setup phase
  logic                                            setup;
  logic                                            access;
  logic                                            setup_q;
  logic      [           ApbAddrW-1:0]             addr_q;
  logic                                            write_q;
  logic                                            error_q;
  logic                                            wr_fire;
  logic                                            addr_mapped;
  logic                                            addr_read_only;
  logic                                            value_refused;
  logic                                            addr_tmpl;
  logic                                            tmpl_refused;
  logic                                            tmpl_busy;
  logic      [           ApbDataW-1:0]             tmpl_rdata;
  logic                                            addr_level;
  logic                                            level_busy;
  logic      [           ApbDataW-1:0]             level_rdata;
  logic                                            ready;

  // Register state
  logic                                            enable_q;
  logic                                            pending_q;
  logic                                            tmpl_set_q;
  cfg_set_t                                        shadow_q;
  cfg_set_t                                        active_q;
  pxt_live_t                                       live_q;
  logic      [            MaxIons-1:0][ CostW-1:0] gate_q;
  logic      [AxiAddrW-SlotBytesW-1:0]             ring_base_q;
  logic      [           SlotIdxW-1:0]             ring_slots_q;
  logic      [           SlotIdxW-1:0]             ring_tail_q;
  logic                                            ring_clear_q;
  logic      [           AxiAddrW-1:0]             cal_offset_base_q;
  logic      [           AxiAddrW-1:0]             cal_gain_base_q;
  logic      [            StrideW-1:0]             cal_stride_q;
  logic      [           AxiAddrW-1:0]             cal_bad_base_q;
  logic      [         ListCountW-1:0]             cal_bad_count_q;

  // Template table access
  logic                                            tmpl_q;
  logic                                            level_q;
  logic                                            tmpl_refused_q;
  logic                                            tmpl_refused_count;

  // Counters and interrupt
  logic      [        NumCounters-1:0][CountW-1:0] counters_value;
  logic      [             NumIrq-1:0]             irq_status;
  logic      [             NumIrq-1:0]             irq_enable;
  logic                                            irq_clear_valid;
  logic                                            irq_enable_valid;
  logic                                            records_owed;
  logic                                            ring_busy;
  logic      [           ApbDataW-1:0]             rd_data;

  function automatic logic [ApbDataW-1:0] mode_word(pxt_mode_e mode, logic [IonCntW-1:0] ions,
                                                    logic [SpeciesCntW-1:0] species,
                                                    logic [FitIterW-1:0] iters);
    logic [ApbDataW-1:0] word;
    word        = '0;
    word[ModeFieldW-1:0] = mode;
    word[14:8]  = ions;
    word[18:16] = species;
    word[26:24] = iters;
    return word;
  endfunction

  function automatic logic [ApbDataW-1:0] size_word(logic [WidthW-1:0] width,
                                                    logic [HeightW-1:0] height);
    logic [ApbDataW-1:0] word;
    word        = '0;
    word[9:0]   = width;
    word[23:16] = height;
    return word;
  endfunction

  function automatic logic in_range(logic [ApbDataW-1:0] value, int unsigned low,
                                    int unsigned high);
    return (32'(value) >= low) && (32'(value) <= high);
  endfunction

  function automatic logic tmpl_size_ok(logic [TmplSizeW-1:0] size);
    return (size == 4'd5) || (size == 4'd7) || (size == 4'd9);
  endfunction

  function automatic logic aperture_ok(logic [ApertureW-1:0] side);
    return side[0] && (side <= ApertureW'(MaxAperture));
  endfunction

  // One of the four per-species words that start at first
  function automatic logic species_word(logic [ApbAddrW-1:0] addr, logic [ApbAddrW-1:0] first);
    return (addr[1:0] == 2'b00) && (addr >= first) && (addr < first + ApbAddrW'(4 * MaxSpecies));
  endfunction

  // Take an access phase whose setup fell in reset as a late setup, so the
  // transfer ends one wait state later instead of hanging the bus
  assign setup  = psel && !setup_q;
  assign access = psel && penable && setup_q;

  // Decode the address
  always_comb begin
    addr_mapped    = 1'b0;
    addr_read_only = 1'b0;
    unique case (paddr)
      AddrId, AddrVersion, AddrStatus, AddrActMode, AddrActTmpl, AddrActPsf, AddrActWinOrigin,
      AddrActWinSize, AddrActRotCenterX, AddrActRotCenterY, AddrActRotStep, AddrRingHead,
      AddrRotAngle, AddrRotRate: begin
        addr_mapped    = 1'b1;
        addr_read_only = 1'b1;
      end
      AddrCtrl, AddrIrqStatus, AddrIrqEnable, AddrShMode, AddrShTmpl, AddrShPsf, AddrShWinOrigin,
      AddrShWinSize, AddrCalCtrl, AddrCalOffset, AddrCalGain, AddrDetBox, AddrDetTaps,
      AddrDetThreshold, AddrMatchThreshold, AddrTrackGain, AddrTrackCoast, AddrAssignSkip,
      AddrAcquire, AddrReorder, AddrFitConverge, AddrCalOffsetBase, AddrCalGainBase,
      AddrCalStride, AddrCalBadBase, AddrCalBadCount, AddrRingBase, AddrRingSlots,
      AddrRingTail, AddrStateEnable, AddrStateAperture, AddrStateWeight, AddrStateRate,
      AddrMotionCtrl, AddrMotionRate, AddrMotionConverge, AddrShRotCenterX, AddrShRotCenterY,
      AddrShRotStep, AddrRotGain, AddrRotMin, AddrRotLimit, AddrRotResidual, AddrRotCoast: begin
        addr_mapped = 1'b1;
      end
      default: begin
        if (paddr[1:0] == 2'b00 && paddr >= AddrStateDarkFirst && paddr <= AddrStateLast) begin
          addr_mapped = 1'b1;
        end
        if (species_word(paddr, AddrMotionBaseFirst) || species_word(paddr, AddrMotionLimitFirst))
        begin
          addr_mapped = 1'b1;
        end
        if (paddr[1:0] == 2'b00 && paddr >= AddrCountFirst &&
            paddr < AddrCountFirst + ApbAddrW'(4 * NumCounters)) begin
          addr_mapped    = 1'b1;
          addr_read_only = 1'b1;
        end
        if (paddr[1:0] == 2'b00 && paddr >= AddrGateFirst &&
            paddr < AddrGateFirst + ApbAddrW'(4 * MaxIons)) begin
          addr_mapped = 1'b1;
        end
        if (addr_tmpl) begin
          addr_mapped = 1'b1;
        end
        if (addr_level) begin
          addr_mapped    = 1'b1;
          addr_read_only = 1'b1;
        end
      end
    endcase
  end


  // Refuse values out of range, and ring changes while records may still be
  // written to the old ring
  always_comb begin
    value_refused = 1'b0;
    unique case (paddr)
      AddrShMode: begin
        value_refused = (pwdata[ModeFieldW-1:0] == '1) ||
            !in_range(ApbDataW'(pwdata[14:8]), 1, MaxIons) ||
            !in_range(ApbDataW'(pwdata[18:16]), 1, MaxSpecies) ||
            !in_range(ApbDataW'(pwdata[26:24]), 1, MaxFitIters);
      end
      AddrShTmpl: begin
        for (int unsigned s = 0; s < MaxSpecies; s++) begin
          if (!tmpl_size_ok(pwdata[TmplSizeW*s+:TmplSizeW])) begin
            value_refused = 1'b1;
          end
        end
      end
      AddrShWinSize: begin
        value_refused = !in_range(ApbDataW'(pwdata[9:0]), MinWidth, MaxWidth) ||
            !in_range(ApbDataW'(pwdata[23:16]), MinHeight, MaxHeight);
      end
      AddrDetBox: begin
        value_refused = !pwdata[0] || !in_range(ApbDataW'(pwdata[3:0]), MinBox, MaxBox);
      end
      AddrRingBase: begin
        value_refused = enable_q || ring_busy || (pwdata[SlotBytesW-1:0] != '0);
      end
      AddrRingSlots: begin
        value_refused = enable_q || ring_busy ||
            !in_range(ApbDataW'(pwdata[15:0]), MinSlots, MaxSlots);
      end
      AddrRingTail: begin
        value_refused = (pwdata[SlotIdxW-1:0] >= ring_slots_q);
      end
      AddrCalOffsetBase, AddrCalGainBase, AddrCalStride, AddrCalBadBase: begin
        value_refused = pwdata[CalAlignW-1:0] != '0;
      end
      AddrStateAperture: begin
        for (int unsigned s = 0; s < MaxSpecies; s++) begin
          if (!aperture_ok(pwdata[ApertureW*s+:ApertureW])) begin
            value_refused = 1'b1;
          end
        end
      end
      AddrMotionCtrl: begin
        value_refused = pwdata[MotionRoundsW-1:0] > MotionRoundsW'(MaxMotionRounds);
      end
      AddrMotionRate: begin
        for (int unsigned s = 0; s < MaxSpecies; s++) begin
          if (pwdata[MotionRateField*s+MotionRateW]) begin
            value_refused = 1'b1;
          end
        end
      end
      AddrRotMin: begin
        value_refused = !in_range(ApbDataW'(pwdata[IonCntW-1:0]), MinRotTracks, MaxIons);
      end
      AddrRotCoast: begin
        value_refused = !in_range(ApbDataW'(pwdata[RotCoastW-1:0]), MinRotCoast, MaxRotCoast);
      end
      default: begin
        value_refused = species_word(paddr, AddrStateBandFirst) &&
            (pwdata[StateBandW-1:0] > pwdata[2*StateBandW-1:StateBandW]);
      end
    endcase
  end

  // Capture the transfer in the setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q        <= 1'b0;
      addr_q         <= '0;
      write_q        <= 1'b0;
      error_q        <= 1'b0;
      tmpl_q         <= 1'b0;
      level_q        <= 1'b0;
      tmpl_refused_q <= 1'b0;
    end else if (setup) begin
      setup_q <= 1'b1;
      addr_q <= paddr;
      write_q <= pwrite;
      error_q <= !addr_mapped ||
          (pwrite && (addr_read_only || pstrb != StrbAll || value_refused || tmpl_refused));
      tmpl_q <= addr_tmpl;
      level_q <= addr_level;
      tmpl_refused_q <= tmpl_refused;
    end else if (access && ready) begin
      setup_q <= 1'b0;
    end
  end

  // Template accesses wait for the matcher and level reads for the
  // discriminator, every other access completes at once
  assign ready = !tmpl_busy && !level_busy;
  assign wr_fire = access && ready && write_q && !error_q && !tmpl_q;
  assign pready = access && ready;
  assign pslverr = pready && error_q;
  assign prdata = (pready && !write_q && !error_q) ? rd_data : '0;

  assign tmpl_refused_count = pready && tmpl_refused_q;

  // Template table access
  pxt_regs_tmpl u_tmpl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .setup                  (setup),
      .paddr                  (paddr),
      .pwrite                 (pwrite),
      .pwdata                 (pwdata[TmplCoefW-1:0]),
      .pstrb                  (pstrb),
      .tmpl_set               (tmpl_set_q),
      .addr_tmpl              (addr_tmpl),
      .refused                (tmpl_refused),
      .busy                   (tmpl_busy),
      .rdata                  (tmpl_rdata),
      .ingest_regs_frame_start(ingest_regs_frame_start),
      .ingest_regs_frame_set  (ingest_regs_frame_set),
      .match_regs_frame_done  (match_regs_frame_done),
      .match_regs_frame_set   (match_regs_frame_set),
      .regs_match_tmpl_valid  (regs_match_tmpl_valid),
      .match_regs_tmpl_ready  (match_regs_tmpl_ready),
      .regs_match_tmpl_req    (regs_match_tmpl_req),
      .match_regs_tmpl_rvalid (match_regs_tmpl_rvalid),
      .match_regs_tmpl_rdata  (match_regs_tmpl_rdata)
  );

  // Level table window
  pxt_regs_level u_level (
      .clk                  (clk),
      .rst_n                (rst_n),
      .setup                (setup),
      .paddr                (paddr),
      .pwrite               (pwrite),
      .addr_level           (addr_level),
      .busy                 (level_busy),
      .rdata                (level_rdata),
      .regs_state_level_req (regs_state_level_req),
      .regs_state_level_addr(regs_state_level_addr),
      .state_regs_level_ack (state_regs_level_ack),
      .state_regs_level_data(state_regs_level_data)
  );

  // Control and commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q   <= 1'b0;
      pending_q  <= 1'b0;
      tmpl_set_q <= 1'b0;
      active_q   <= CfgReset;
    end else begin
      if (wr_fire && addr_q == AddrCtrl) begin
        enable_q <= pwdata[0];
      end
      if (ingest_regs_capture) begin
        active_q   <= shadow_q;
        tmpl_set_q <= !tmpl_set_q;
      end
      if (wr_fire && addr_q == AddrCtrl && pwdata[1]) begin
        pending_q <= 1'b1;
      end else if (ingest_regs_capture) begin
        pending_q <= 1'b0;
      end
    end
  end

  // Shadow set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CfgReset;
    end else if (wr_fire) begin
      unique case (addr_q)
        AddrShMode: begin
          shadow_q.mode          <= pxt_mode_e'(pwdata[ModeFieldW-1:0]);
          shadow_q.ion_count     <= pwdata[14:8];
          shadow_q.species_count <= pwdata[18:16];
          shadow_q.fit_iters     <= pwdata[26:24];
        end
        AddrShTmpl: begin
          shadow_q.tmpl_size <= pwdata[15:0];
        end
        AddrShPsf: begin
          shadow_q.psf_width <= pwdata;
        end
        AddrShWinOrigin: begin
          shadow_q.win_x0 <= pwdata[15:0];
          shadow_q.win_y0 <= pwdata[31:16];
        end
        AddrShWinSize: begin
          shadow_q.win_width  <= pwdata[9:0];
          shadow_q.win_height <= pwdata[23:16];
        end
        AddrShRotCenterX: begin
          shadow_q.rot_center_x <= pwdata[CenterW-1:0];
        end
        AddrShRotCenterY: begin
          shadow_q.rot_center_y <= pwdata[CenterW-1:0];
        end
        AddrShRotStep: begin
          shadow_q.rot_step <= pwdata[AngleW-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // Live parameters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= LiveReset;
    end else if (wr_fire) begin
      unique case (addr_q)
        AddrCalCtrl:        live_q.cal_enable <= pwdata[0];
        AddrCalOffset:      live_q.cal_offset <= pwdata[15:0];
        AddrCalGain:        live_q.cal_gain <= pwdata[15:0];
        AddrDetBox:         live_q.box_width <= pwdata[3:0];
        AddrDetTaps:        live_q.gauss_tap <= pwdata;
        AddrDetThreshold:   live_q.det_threshold <= pwdata[23:0];
        AddrMatchThreshold: live_q.match_threshold <= pwdata[15:0];
        AddrTrackGain: begin
          live_q.track_alpha <= pwdata[7:0];
          live_q.track_beta  <= pwdata[15:8];
        end
        AddrTrackCoast:     live_q.coast_limit <= pwdata;
        AddrAssignSkip: begin
          live_q.skip_site_cost <= pwdata[15:0];
          live_q.skip_ion_cost  <= pwdata[31:16];
        end
        AddrAcquire: begin
          live_q.acquire_margin <= pwdata[15:0];
          live_q.acquire_frames <= pwdata[19:16];
        end
        AddrReorder: begin
          live_q.reorder_margin <= pwdata[15:0];
          live_q.reorder_frames <= pwdata[19:16];
        end
        AddrFitConverge:    live_q.converge_threshold <= pwdata[15:0];
        AddrStateEnable:    live_q.state.enable <= pwdata[MaxSpecies-1:0];
        AddrStateAperture:  live_q.state.aperture <= pwdata[ApertureW*MaxSpecies-1:0];
        AddrStateWeight:    live_q.state.weight <= pwdata;
        AddrStateRate:      live_q.state.rate <= pwdata[StateRateW*MaxSpecies-1:0];
        AddrMotionCtrl: begin
          live_q.motion.rounds <= pwdata[MotionRoundsW-1:0];
          live_q.motion.enable <= pwdata[MotionEnableLsb+:MaxSpecies];
        end
        AddrMotionRate: begin
          for (int unsigned s = 0; s < MaxSpecies; s++) begin
            live_q.motion.rate[s] <= pwdata[MotionRateField*s+:MotionRateW];
          end
        end
        AddrMotionConverge: live_q.motion.converge <= pwdata[MotionConvW-1:0];
        AddrRotGain:        live_q.rot.gain <= pwdata[RotGainW-1:0];
        AddrRotMin:         live_q.rot.min_tracks <= pwdata[IonCntW-1:0];
        AddrRotLimit:       live_q.rot.limit <= pwdata[RotLimitW-1:0];
        AddrRotResidual:    live_q.rot.residual <= pwdata[RotResidualW-1:0];
        AddrRotCoast:       live_q.rot.coast <= pwdata[RotCoastW-1:0];
        default: begin
          for (int unsigned s = 0; s < MaxSpecies; s++) begin
            if (addr_q == AddrMotionBaseFirst + ApbAddrW'(4 * s)) begin
              live_q.motion.base[s] <= pwdata[MotionBaseW-1:0];
            end
            if (addr_q == AddrMotionLimitFirst + ApbAddrW'(4 * s)) begin
              live_q.motion.limit[s] <= pwdata[MotionLimitW-1:0];
            end
            if (addr_q == AddrStateDarkFirst + ApbAddrW'(4 * s)) begin
              live_q.state.dark[s] <= pwdata[StateCountW-1:0];
            end
            if (addr_q == AddrStateBrightFirst + ApbAddrW'(4 * s)) begin
              live_q.state.bright[s] <= pwdata[StateCountW-1:0];
            end
            if (addr_q == AddrStateBandFirst + ApbAddrW'(4 * s)) begin
              live_q.state.band_low[s]  <= pwdata[StateBandW-1:0];
              live_q.state.band_high[s] <= pwdata[2*StateBandW-1:StateBandW];
            end
          end
        end
      endcase
    end
  end

  // Calibration map registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_offset_base_q <= '0;
      cal_gain_base_q   <= '0;
      cal_stride_q      <= '0;
      cal_bad_base_q    <= '0;
      cal_bad_count_q   <= '0;
    end else if (wr_fire) begin
      unique case (addr_q)
        AddrCalOffsetBase: cal_offset_base_q <= pwdata;
        AddrCalGainBase:   cal_gain_base_q <= pwdata;
        AddrCalStride:     cal_stride_q <= pwdata[StrideW-1:0];
        AddrCalBadBase:    cal_bad_base_q <= pwdata;
        AddrCalBadCount:   cal_bad_count_q <= pwdata[ListCountW-1:0];
        default: begin
        end
      endcase
    end
  end

  // Gate table
  for (genvar g = 0; g < MaxIons; g++) begin : g_gate
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gate_q[g] <= '1;
      end else if (wr_fire && addr_q == AddrGateFirst + ApbAddrW'(4 * g)) begin
        gate_q[g] <= pwdata[CostW-1:0];
      end
    end
  end

  // Ring registers; a slot count write also empties the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_q  <= '0;
      ring_slots_q <= SlotIdxW'(2);
      ring_tail_q  <= '0;
      ring_clear_q <= 1'b0;
    end else begin
      ring_clear_q <= wr_fire && addr_q == AddrRingSlots;
      if (wr_fire && addr_q == AddrRingBase) begin
        ring_base_q <= pwdata[AxiAddrW-1:SlotBytesW];
      end
      if (wr_fire && addr_q == AddrRingSlots) begin
        ring_slots_q <= pwdata[SlotIdxW-1:0];
        ring_tail_q  <= '0;
      end
      if (wr_fire && addr_q == AddrRingTail) begin
        ring_tail_q <= pwdata[SlotIdxW-1:0];
      end
    end
  end

  assign irq_clear_valid  = wr_fire && addr_q == AddrIrqStatus;
  assign irq_enable_valid = wr_fire && addr_q == AddrIrqEnable;

  pxt_regs_counters #(
      .NumCounters(NumCounters)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .all_regs_count  (all_regs_count),
      .irq_clear_valid (irq_clear_valid),
      .irq_clear_mask  (pwdata[NumIrq-1:0]),
      .irq_enable_valid(irq_enable_valid),
      .irq_enable_value(pwdata[NumIrq-1:0]),
      .tmpl_refused    (tmpl_refused_count),
      .counters_value  (counters_value),
      .irq_status      (irq_status),
      .irq_enable      (irq_enable),
      .irq             (irq),
      .records_owed    (records_owed)
  );

  assign ring_busy = ingest_regs_frame_active || ingest_regs_frame_held || records_owed;

  // Read mux, from flops and the captured address
  always_comb begin
    logic [CountIdxW-1:0] count_idx;
    logic [ GateIdxW-1:0] gate_idx;
    count_idx = CountIdxW'((addr_q - AddrCountFirst) >> 2);
    gate_idx  = GateIdxW'((addr_q - AddrGateFirst) >> 2);
    rd_data   = '0;
    unique case (addr_q)
      AddrId: rd_data = IdValue;
      AddrVersion: rd_data = VersionValue;
      AddrCtrl: rd_data = {30'b0, pending_q, enable_q};
      AddrStatus: rd_data = {28'b0, ring_busy, tmpl_set_q, ingest_regs_frame_active, pending_q};
      AddrIrqStatus: rd_data = ApbDataW'(irq_status);
      AddrIrqEnable: rd_data = ApbDataW'(irq_enable);
      AddrShMode:
      rd_data =
          mode_word(shadow_q.mode, shadow_q.ion_count, shadow_q.species_count, shadow_q.fit_iters);
      AddrShTmpl: rd_data = ApbDataW'(shadow_q.tmpl_size);
      AddrShPsf: rd_data = shadow_q.psf_width;
      AddrShWinOrigin: rd_data = {shadow_q.win_y0, shadow_q.win_x0};
      AddrShWinSize: rd_data = size_word(shadow_q.win_width, shadow_q.win_height);
      AddrShRotCenterX: rd_data = ApbDataW'(shadow_q.rot_center_x);
      AddrShRotCenterY: rd_data = ApbDataW'(shadow_q.rot_center_y);
      AddrShRotStep: rd_data = ApbDataW'(unsigned'(shadow_q.rot_step));
      AddrActMode:
      rd_data =
          mode_word(active_q.mode, active_q.ion_count, active_q.species_count, active_q.fit_iters);
      AddrActTmpl: rd_data = ApbDataW'(active_q.tmpl_size);
      AddrActPsf: rd_data = active_q.psf_width;
      AddrActWinOrigin: rd_data = {active_q.win_y0, active_q.win_x0};
      AddrActWinSize: rd_data = size_word(active_q.win_width, active_q.win_height);
      AddrActRotCenterX: rd_data = ApbDataW'(active_q.rot_center_x);
      AddrActRotCenterY: rd_data = ApbDataW'(active_q.rot_center_y);
      AddrActRotStep: rd_data = ApbDataW'(unsigned'(active_q.rot_step));
      AddrCalCtrl: rd_data = ApbDataW'(live_q.cal_enable);
      AddrCalOffset: rd_data = ApbDataW'(live_q.cal_offset);
      AddrCalGain: rd_data = ApbDataW'(live_q.cal_gain);
      AddrDetBox: rd_data = ApbDataW'(live_q.box_width);
      AddrDetTaps: rd_data = live_q.gauss_tap;
      AddrDetThreshold: rd_data = ApbDataW'(unsigned'(live_q.det_threshold));
      AddrMatchThreshold: rd_data = ApbDataW'(live_q.match_threshold);
      AddrTrackGain: rd_data = {16'b0, live_q.track_beta, live_q.track_alpha};
      AddrTrackCoast: rd_data = live_q.coast_limit;
      AddrAssignSkip: rd_data = {live_q.skip_ion_cost, live_q.skip_site_cost};
      AddrAcquire: rd_data = {12'b0, live_q.acquire_frames, live_q.acquire_margin};
      AddrReorder: rd_data = {12'b0, live_q.reorder_frames, live_q.reorder_margin};
      AddrFitConverge: rd_data = ApbDataW'(live_q.converge_threshold);
      AddrCalOffsetBase: rd_data = cal_offset_base_q;
      AddrCalGainBase: rd_data = cal_gain_base_q;
      AddrCalStride: rd_data = ApbDataW'(cal_stride_q);
      AddrCalBadBase: rd_data = cal_bad_base_q;
      AddrCalBadCount: rd_data = ApbDataW'(cal_bad_count_q);
      AddrRingBase: rd_data = {ring_base_q, SlotBytesW'(0)};
      AddrRingSlots: rd_data = ApbDataW'(ring_slots_q);
      AddrRingHead: rd_data = ApbDataW'(result_regs_ring_head);
      AddrRingTail: rd_data = ApbDataW'(ring_tail_q);
      AddrStateEnable: rd_data = ApbDataW'(live_q.state.enable);
      AddrStateAperture: rd_data = ApbDataW'(live_q.state.aperture);
      AddrStateWeight: rd_data = live_q.state.weight;
      AddrStateRate: rd_data = ApbDataW'(live_q.state.rate);
      AddrMotionCtrl: begin
        rd_data[MotionRoundsW-1:0]            = live_q.motion.rounds;
        rd_data[MotionEnableLsb+:MaxSpecies] = live_q.motion.enable;
      end
      AddrMotionRate: begin
        for (int unsigned s = 0; s < MaxSpecies; s++) begin
          rd_data[MotionRateField*s+:MotionRateW] = live_q.motion.rate[s];
        end
      end
      AddrMotionConverge: rd_data = ApbDataW'(live_q.motion.converge);
      AddrRotGain: rd_data = ApbDataW'(live_q.rot.gain);
      AddrRotMin: rd_data = ApbDataW'(live_q.rot.min_tracks);
      AddrRotLimit: rd_data = ApbDataW'(live_q.rot.limit);
      AddrRotResidual: rd_data = ApbDataW'(live_q.rot.residual);
      AddrRotCoast: rd_data = ApbDataW'(live_q.rot.coast);
      AddrRotAngle: rd_data = ApbDataW'(track_regs_rot_angle);
      AddrRotRate: rd_data = ApbDataW'(track_regs_rot_rate);
      default: begin
        if (tmpl_q) begin
          rd_data = tmpl_rdata;
        end else if (level_q) begin
          rd_data = level_rdata;
        end else if (addr_q >= AddrMotionBaseFirst && addr_q < AddrGateFirst) begin
          for (int unsigned s = 0; s < MaxSpecies; s++) begin
            if (addr_q == AddrMotionBaseFirst + ApbAddrW'(4 * s)) begin
              rd_data = ApbDataW'(live_q.motion.base[s]);
            end
            if (addr_q == AddrMotionLimitFirst + ApbAddrW'(4 * s)) begin
              rd_data = ApbDataW'(live_q.motion.limit[s]);
            end
          end
        end else if (addr_q >= AddrStateDarkFirst && addr_q <= AddrStateLast) begin
          for (int unsigned s = 0; s < MaxSpecies; s++) begin
            if (addr_q == AddrStateDarkFirst + ApbAddrW'(4 * s)) begin
              rd_data = ApbDataW'(live_q.state.dark[s]);
            end
            if (addr_q == AddrStateBrightFirst + ApbAddrW'(4 * s)) begin
              rd_data = ApbDataW'(live_q.state.bright[s]);
            end
            if (addr_q == AddrStateBandFirst + ApbAddrW'(4 * s)) begin
              rd_data = {live_q.state.band_high[s], live_q.state.band_low[s]};
            end
          end
        end else if (addr_q < AddrGateFirst) begin
          for (int unsigned c = 0; c < NumCounters; c++) begin
            if (32'(count_idx) == c) begin
              rd_data = counters_value[c];
            end
          end
        end else begin
          rd_data = ApbDataW'(gate_q[gate_idx]);
        end
      end
    endcase
  end

  // Outputs
  assign regs_all_enable            = enable_q;
  assign regs_ingest_commit_pending = pending_q;
  assign regs_all_live              = live_q;
  assign regs_cal_offset_base       = cal_offset_base_q;
  assign regs_cal_gain_base         = cal_gain_base_q;
  assign regs_cal_stride            = cal_stride_q;
  assign regs_cal_bad_base          = cal_bad_base_q;
  assign regs_cal_bad_count         = cal_bad_count_q;
  assign regs_track_gate            = gate_q;
  assign regs_result_ring_base      = {ring_base_q, SlotBytesW'(0)};
  assign regs_result_ring_slots     = ring_slots_q;
  assign regs_result_ring_tail      = ring_tail_q;
  assign regs_result_ring_clear     = ring_clear_q;

  always_comb begin
    regs_ingest_cfg               = '0;
    regs_ingest_cfg.mode          = active_q.mode;
    regs_ingest_cfg.ion_count     = active_q.ion_count;
    regs_ingest_cfg.species_count = active_q.species_count;
    regs_ingest_cfg.tmpl_size     = active_q.tmpl_size;
    regs_ingest_cfg.psf_width     = active_q.psf_width;
    regs_ingest_cfg.fit_iters     = active_q.fit_iters;
    regs_ingest_cfg.win_x0        = active_q.win_x0;
    regs_ingest_cfg.win_y0        = active_q.win_y0;
    regs_ingest_cfg.win_width     = active_q.win_width;
    regs_ingest_cfg.win_height    = active_q.win_height;
    regs_ingest_cfg.rot_center_x  = active_q.rot_center_x;
    regs_ingest_cfg.rot_center_y  = active_q.rot_center_y;
    regs_ingest_cfg.rot_step      = active_q.rot_step;
    regs_ingest_cfg.tmpl_set      = tmpl_set_q;
  end

endmodule
