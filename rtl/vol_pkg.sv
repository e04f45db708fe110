// Volery-MIMO shared definitions

package vol_pkg;

  // The package lists every size, format, code and register of the block for
  // the documents, the register header and the testbenches, so a build need
  // not use each of them.
  // verilator lint_off UNUSEDPARAM

  // ---------------------------------------------------------------------------
  // Build-time configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned lanes;
    int unsigned max_layers;
    int unsigned max_ant;
    int unsigned group_sc;
    int unsigned queue_depth;
    int unsigned axi_id_w;
    int unsigned axi_addr_w;
    int unsigned axi_data_w;
    int unsigned max_outstanding;
  } vol_cfg_t;

  localparam vol_cfg_t VolCfgDefault = '{
      lanes: 256,
      max_layers: 4,
      max_ant: 4,
      group_sc: 48,
      queue_depth: 16,
      axi_id_w: 4,
      axi_addr_w: 64,
      axi_data_w: 256,
      max_outstanding: 16
  };

  // Reduced lane count for the layout run; every other size is unchanged
  localparam vol_cfg_t VolCfgLayout = '{
      lanes: 64,
      max_layers: 4,
      max_ant: 4,
      group_sc: 48,
      queue_depth: 16,
      axi_id_w: 4,
      axi_addr_w: 64,
      axi_data_w: 256,
      max_outstanding: 16
  };

  // ---------------------------------------------------------------------------
  // Fixed sizes shared by every build
  // ---------------------------------------------------------------------------

  localparam int unsigned MaxLayers = 4;
  localparam int unsigned MaxAnt = 4;
  localparam int unsigned MaxOrders = 4;
  localparam int unsigned MaxLevels = 16;
  localparam int unsigned MaxPoints = 256;
  localparam int unsigned MaxBits = 8;
  localparam int unsigned GroupSc = 48;
  localparam int unsigned MaxSym = 14;
  localparam int unsigned MaxNsc = 3276;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned AddrW = 64;
  localparam int unsigned DataW = 256;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned MaxBurst = 16;

  // REs that a lane driver may have started but not yet delivered to vol_llr
  localparam int unsigned LaneReInFlight = 16;

  // Cycles from a lane input to its metric
  localparam int unsigned LaneLatency = 3;

  // REs between acceptance and delivery in vol_mf, which is also the depth of
  // the gain queue of vol_mf_lin. Twelve cover the pipeline at one RE per 4
  // cycles, and two more keep the rate through short output stalls.
  localparam int unsigned MfSlots = 14;

  localparam int unsigned JobSeqW = 4;
  localparam int unsigned RecoverW = 10;  // recoveries of one RE, at most 4 * 255
  localparam int unsigned TagW = 16;
  localparam int unsigned NscW = 12;
  localparam int unsigned SymW = 4;
  localparam int unsigned EstIdxW = 6;
  localparam int unsigned ReIdxW = 16;
  localparam int unsigned LevelW = 4;
  localparam int unsigned LabelW = 8;
  localparam int unsigned LayerW = 2;
  localparam int unsigned OrderW = 2;
  localparam int unsigned LenW = 16;
  localparam int unsigned CntW = 16;
  localparam int unsigned WideCntW = 32;
  localparam int unsigned CycW = 32;

  // ---------------------------------------------------------------------------
  // Fixed-point formats (S = signed, U = unsigned; integer.fraction bits)
  // ---------------------------------------------------------------------------

  localparam int unsigned SampleW = 16;  // S16.0 mantissa per component
  localparam int unsigned ExpW = 4;  // block exponent, unsigned
  localparam int unsigned CovDiagW = 16;  // U16.0

  localparam int unsigned HsW = 21;  // S11.10 scaled channel
  localparam int unsigned HsFrac = 10;
  localparam int unsigned GW = 34;  // S24.10 loaded Gram entry
  localparam int unsigned GFrac = 10;
  localparam int unsigned LW = 24;  // S14.10 factor entry
  localparam int unsigned LFrac = 10;
  localparam int unsigned BW = 34;  // S24.10 matched-filter output
  localparam int unsigned CW = 28;  // S18.10 substitution target
  localparam int unsigned ProdW = 29;  // S19.10 factor times level, partial sum
  localparam int unsigned ShatW = 16;  // S6.10 unconstrained estimate
  localparam int unsigned ZW = 26;  // S16.10 decision-feedback target
  localparam int unsigned DfeW = 22;  // S12.10 decision-feedback slope
  localparam int unsigned KappaW = 16;  // U5.11 decision-feedback gain
  localparam int unsigned ResW = 15;  // S9.6 lane residual
  localparam int unsigned ResFrac = 6;
  localparam int unsigned MetricW = 20;  // U16.4 metric and cost
  localparam int unsigned MetricFrac = 4;
  localparam int unsigned LinWeightW = 24;  // U12.12 linear-mode weight
  localparam logic [MetricW-1:0] MetricMax = '1;
  // U18.4 lane and final metric: a saturated distance plus the whole costs of one layer, or a
  // depth-1 metric of exact mode plus a saturated distance and costs. Every present path stays
  // below FinalMax, which an idle lane and an absent path take.
  localparam int unsigned FinalW = MetricW + 2;
  localparam logic [FinalW-1:0] FinalMax = '1;

  localparam int unsigned IsqW = 17;  // U1.16 inverse square root mantissa
  localparam int unsigned IsqExpW = 6;  // signed power of two
  localparam int unsigned N0MantW = 16;  // U2.14, 1 <= m < 4
  localparam int unsigned N0ExpW = 6;  // signed power of four
  localparam int unsigned Mcq2W = 18;  // U2.16, m * c_q^2
  localparam int unsigned KinW = 18;  // U6.12, m / LLR_SCALE
  localparam int unsigned KoutW = 18;  // U4.14, LLR_SCALE / m
  localparam int unsigned PivotW = 24;  // U16.8 layer pivot
  localparam int unsigned LlrW = 8;  // S8.0 output and a priori LLR
  localparam int unsigned LlrScaleW = 8;  // U4.4
  localparam int unsigned PriorWeightW = LlrW + KinW - 8;  // U12.4, rnd(|la| K_in, 8)
  localparam int unsigned N0FloorW = 24;  // U16.8
  localparam int unsigned DeltaW = 16;  // U0.16 covariance loading
  localparam int unsigned PivotFloorW = 16;  // U8.8
  localparam int unsigned WhitenW = 24;  // S24.0 whitened channel and sample, per part
  localparam int unsigned WhitenCoefW = 30;  // S16.14 whitening matrix entry, per part
  localparam int unsigned WhitenFrac = 14;
  localparam int unsigned WhitenEntries = 10;  // lower triangle of 4 x 4, row by row

  // Hardware minimums of the robustness registers
  localparam logic [N0FloorW-1:0] N0FloorMin = 24'h040000;
  localparam logic [DeltaW-1:0] DeltaMin = 16'd16;

  // Constellation constants per modulation: c_q, c_q^2 and 1/c_q^2
  localparam logic [15:0] CqTable[4] = '{16'd46341, 16'd20724, 16'd10112, 16'd5026};
  localparam logic [15:0] Cq2Table[4] = '{16'd32768, 16'd6554, 16'd1560, 16'd386};
  localparam logic [7:0] CqInvSqTable[4] = '{8'd2, 8'd10, 8'd42, 8'd170};

  // ---------------------------------------------------------------------------
  // Enumerations and codes
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ModQpsk   = 2'd0,
    Mod16Qam  = 2'd1,
    Mod64Qam  = 2'd2,
    Mod256Qam = 2'd3
  } vol_mod_e;

  typedef enum logic [1:0] {
    ModeExact   = 2'd0,
    ModeTrellis = 2'd1,
    ModeLinear  = 2'd2,
    ModeInvalid = 2'd3
  } vol_mode_e;

  typedef enum logic [7:0] {
    StatusOk        = 8'd0,
    StatusMalformed = 8'd1,
    StatusReadErr   = 8'd2,
    StatusWriteErr  = 8'd3,
    StatusStatusErr = 8'd4
  } vol_status_e;

  // Descriptor check field numbers, lowest number reported first
  typedef enum logic [7:0] {
    FieldNone       = 8'd0,
    FieldNt         = 8'd1,
    FieldNr         = 8'd2,
    FieldMode       = 8'd3,
    FieldDensity    = 8'd4,
    FieldU          = 8'd5,
    FieldP          = 8'd6,
    FieldNsc        = 8'd7,
    FieldNsym       = 8'd8,
    FieldLlrScale   = 8'd9,
    FieldChAddr     = 8'd10,
    FieldGrpAddr    = 8'd11,
    FieldYAddr      = 8'd12,
    FieldLaAddr     = 8'd13,
    FieldLlrAddr    = 8'd14,
    FieldStatusAddr = 8'd15,
    FieldReserved   = 8'd16,
    FieldNtNr       = 8'd17,
    FieldExactNt    = 8'd18,
    FieldUp         = 8'd19
  } vol_field_e;

  // Read streams of the memory master
  typedef enum logic [1:0] {
    RdGroup   = 2'd0,
    RdChannel = 2'd1,
    RdSample  = 2'd2,
    RdPrior   = 2'd3
  } vol_rd_kind_e;

  typedef enum logic {
    WrLlr    = 1'b0,
    WrStatus = 1'b1
  } vol_wr_kind_e;

  // Event flag bits of the status record and the monitor
  typedef enum int unsigned {
    EvClip    = 0,
    EvClamp   = 1,
    EvFloor   = 2,
    EvErase   = 3,
    EvRecover = 4,
    EvPoison  = 5,
    EvWhiten  = 6
  } vol_event_e;
  localparam int unsigned EventW = 7;

  // Interrupt cause bits
  typedef enum int unsigned {
    IrqJobDone = 0,
    IrqJobError = 1,
    IrqElogOvf = 2,
    IrqPushRefused = 3
  } vol_irq_e;
  localparam int unsigned IrqW = 4;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets of 32-bit registers)
  // ---------------------------------------------------------------------------

  localparam int unsigned RegAddrW = 12;
  localparam logic [RegAddrW-1:0] RegId = 12'h000;
  localparam logic [RegAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [RegAddrW-1:0] RegStatus = 12'h008;
  localparam logic [RegAddrW-1:0] RegIrqStatus = 12'h00C;
  localparam logic [RegAddrW-1:0] RegIrqEnable = 12'h010;
  localparam logic [RegAddrW-1:0] RegPivotFloor = 12'h014;
  localparam logic [RegAddrW-1:0] RegN0Floor = 12'h018;
  localparam logic [RegAddrW-1:0] RegCovLoad = 12'h01C;
  localparam logic [RegAddrW-1:0] RegClipLevel = 12'h020;
  localparam logic [RegAddrW-1:0] RegClipShift = 12'h024;
  localparam logic [RegAddrW-1:0] RegElogStatus = 12'h028;
  localparam logic [RegAddrW-1:0] RegElogPop = 12'h02C;
  localparam logic [RegAddrW-1:0] RegElogInfo = 12'h030;
  localparam logic [RegAddrW-1:0] RegElogAddrLo = 12'h034;
  localparam logic [RegAddrW-1:0] RegElogAddrHi = 12'h038;
  localparam logic [RegAddrW-1:0] RegCntJobs = 12'h040;
  localparam logic [RegAddrW-1:0] RegCntErrors = 12'h044;
  localparam logic [RegAddrW-1:0] RegCntClips = 12'h048;
  localparam logic [RegAddrW-1:0] RegCntClamps = 12'h04C;
  localparam logic [RegAddrW-1:0] RegCntFloors = 12'h050;
  localparam logic [RegAddrW-1:0] RegCntErasures = 12'h054;
  localparam logic [RegAddrW-1:0] RegCntRecoveries = 12'h058;
  localparam logic [RegAddrW-1:0] RegCntWhiten = 12'h05C;
  localparam logic [RegAddrW-1:0] RegJobTag = 12'h100;
  localparam logic [RegAddrW-1:0] RegJobShape = 12'h104;
  localparam logic [RegAddrW-1:0] RegJobTrellis = 12'h108;
  localparam logic [RegAddrW-1:0] RegJobSize = 12'h10C;
  localparam logic [RegAddrW-1:0] RegJobScale = 12'h110;
  localparam logic [RegAddrW-1:0] RegJobChLo = 12'h120;
  localparam logic [RegAddrW-1:0] RegJobChHi = 12'h124;
  localparam logic [RegAddrW-1:0] RegJobGrpLo = 12'h128;
  localparam logic [RegAddrW-1:0] RegJobGrpHi = 12'h12C;
  localparam logic [RegAddrW-1:0] RegJobYLo = 12'h130;
  localparam logic [RegAddrW-1:0] RegJobYHi = 12'h134;
  localparam logic [RegAddrW-1:0] RegJobLaLo = 12'h138;
  localparam logic [RegAddrW-1:0] RegJobLaHi = 12'h13C;
  localparam logic [RegAddrW-1:0] RegJobLlrLo = 12'h140;
  localparam logic [RegAddrW-1:0] RegJobLlrHi = 12'h144;
  localparam logic [RegAddrW-1:0] RegJobStatLo = 12'h148;
  localparam logic [RegAddrW-1:0] RegJobStatHi = 12'h14C;
  localparam logic [RegAddrW-1:0] RegJobPush = 12'h150;

  // Identifier fields, most significant first
  localparam int unsigned IdCodeW = 24;
  localparam int unsigned IdVersionW = 4;
  localparam logic [IdCodeW-1:0] IdCode = 24'h564F4C;  // "VOL" in ASCII
  localparam logic [IdVersionW-1:0] IdMajor = 4'd1;
  localparam logic [IdVersionW-1:0] IdMinor = 4'd0;
  localparam logic [31:0] IdValue = {IdCode, IdMajor, IdMinor};

  // Reset values of the global registers
  localparam logic [PivotFloorW-1:0] PivotFloorReset = 16'h0000;
  localparam logic [N0FloorW-1:0] N0FloorReset = 24'h040000;
  localparam logic [DeltaW-1:0] DeltaReset = 16'h0400;
  localparam logic [14:0] ClipLevelReset = 15'h7FFF;
  localparam logic [2:0] ClipShiftReset = 3'd1;

  // ---------------------------------------------------------------------------
  // Bus structs of the default build
  // ---------------------------------------------------------------------------

  localparam int unsigned AxiIdW = 4;

  typedef struct packed {
    logic [RegAddrW-1:0] paddr;
    logic psel;
    logic penable;
    logic pwrite;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } vol_apb_req_t;

  typedef struct packed {
    logic [31:0] prdata;
    logic pready;
    logic pslverr;
  } vol_apb_rsp_t;

  typedef struct packed {
    logic aw_valid;
    logic [AxiIdW-1:0] aw_id;
    logic [AddrW-1:0] aw_addr;
    logic [7:0] aw_len;
    logic [2:0] aw_size;
    logic [1:0] aw_burst;
    logic [3:0] aw_cache;
    logic [2:0] aw_prot;
    logic w_valid;
    logic [DataW-1:0] w_data;
    logic [StrbW-1:0] w_strb;
    logic w_last;
    logic b_ready;
    logic ar_valid;
    logic [AxiIdW-1:0] ar_id;
    logic [AddrW-1:0] ar_addr;
    logic [7:0] ar_len;
    logic [2:0] ar_size;
    logic [1:0] ar_burst;
    logic [3:0] ar_cache;
    logic [2:0] ar_prot;
    logic r_ready;
  } vol_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [AxiIdW-1:0] b_id;
    logic [1:0] b_resp;
    logic ar_ready;
    logic r_valid;
    logic [AxiIdW-1:0] r_id;
    logic [DataW-1:0] r_data;
    logic [1:0] r_resp;
    logic r_last;
  } vol_axi_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // ---------------------------------------------------------------------------
  // Job descriptor as written by software
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [2:0] nt;
    logic [2:0] nr;
    vol_mod_e modulation;
    vol_mode_e mode;
    logic [1:0] density;  // 0: every subcarrier, 1: every 2nd, 2: every 4th
    logic apriori_en;
    logic purge_en;
    logic [4:0] u;
    logic [4:0] p;
    logic [NscW-1:0] nsc;
    logic [SymW-1:0] nsym;
    logic [LlrScaleW-1:0] llr_scale;
    logic reserved;  // OR of every reserved bit written to the shadow registers
    logic [AddrW-1:0] ch_addr;
    logic [AddrW-1:0] grp_addr;
    logic [AddrW-1:0] y_addr;
    logic [AddrW-1:0] la_addr;
    logic [AddrW-1:0] llr_addr;
    logic [AddrW-1:0] status_addr;
  } vol_desc_t;

  // Global registers sampled when a job leaves the queue
  typedef struct packed {
    logic [PivotFloorW-1:0] pivot_floor;
    logic [N0FloorW-1:0] n0_floor;
    logic [DeltaW-1:0] delta;
    logic [14:0] clip_level;
    logic [2:0] clip_shift;
  } vol_glob_t;

  // Dequeued and checked job, csr to seq
  typedef struct packed {
    vol_desc_t   desc;
    vol_glob_t   glob;
    vol_status_e code;
    vol_field_e  field;
  } vol_job_t;

  // Job fields that travel with every record and RE
  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    logic [2:0] nt;
    logic [2:0] nr;
    vol_mod_e modulation;
    vol_mode_e mode;
    logic apriori_en;
    logic purge_en;
    logic [4:0] u;
    logic [4:0] p;
    logic [LlrScaleW-1:0] llr_scale;
    logic [2:0] clip_shift;
  } vol_jobinfo_t;

  // ---------------------------------------------------------------------------
  // Monitor events and job end
  // ---------------------------------------------------------------------------

  // Erasures reach 183,456 and recoveries more in the largest four-layer job
  typedef struct packed {
    logic [CntW-1:0] clips;
    logic [CntW-1:0] clamps;
    logic [CntW-1:0] floors;
    logic [WideCntW-1:0] erasures;
    logic [WideCntW-1:0] recoveries;
    logic [CntW-1:0] whiten;
  } vol_counts_t;

  // Job start and end, seq to mon and csr
  typedef struct packed {logic [JobSeqW-1:0] jseq;} vol_job_start_t;

  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    logic [TagW-1:0] tag;
    vol_status_e code;
    vol_field_e field;
    logic [AddrW-1:0] err_addr;
    logic status_written;  // a status record was written for this job
  } vol_job_end_t;

  // Status record image, mon to seq, one beat
  typedef struct packed {
    logic [WideCntW-1:0] recoveries;
    logic [CycW-1:0] cycles;
    logic [31:0] worst_pivot;  // U16.8 in bits 23:0
    logic [WideCntW-1:0] erasures;
    logic [15:0] reserved;
    logic [15:0] whiten;
    logic [15:0] floors;
    logic [15:0] clamps;
    logic [15:0] clips;
    logic [15:0] events;
    logic [7:0] field;
    logic [7:0] code;
    logic [TagW-1:0] tag;
  } vol_status_rec_t;

  // Error log entry
  typedef struct packed {
    logic [TagW-1:0] tag;
    vol_status_e code;
    vol_field_e field;
    logic [AddrW-1:0] addr;
  } vol_elog_t;

  // ---------------------------------------------------------------------------
  // Memory master commands and records
  // ---------------------------------------------------------------------------

  // Read of one contiguous chunk, cut into records of rec_bytes each
  typedef struct packed {
    vol_rd_kind_e kind;
    logic [JobSeqW-1:0] jseq;
    logic [AddrW-1:0] addr;
    logic [LenW-1:0] bytes;
    logic [5:0] rec_bytes;  // 1 to 32; channel entries of 64 bytes use 32 and two records
  } vol_rd_cmd_t;

  // One record of a read stream, payload left-aligned at byte 0
  typedef struct packed {
    vol_rd_kind_e kind;
    logic [JobSeqW-1:0] jseq;
    logic poisoned;
    logic last;  // last record of the command
    logic [DataW-1:0] data;
  } vol_rd_rec_t;

  // LLR write of one contiguous chunk, whose beats come from the LLR unit
  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    logic [AddrW-1:0] addr;  // 32-byte aligned beat address of the first beat
    logic [LenW-1:0] beats;
  } vol_llr_cmd_t;

  // Status record write of one beat
  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    logic [AddrW-1:0]   addr;  // 32-byte aligned beat address
    logic [DataW-1:0]   data;
  } vol_stat_cmd_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;  // last beat of the command
  } vol_wr_beat_t;

  // Completion and error reports of the memory master, one per cycle
  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    logic rd_err;  // first read error of the job
    logic wr_err;  // first write error of the job
    logic wr_done;  // a write command completed (all B responses)
    vol_wr_kind_e wr_kind;
    logic [AddrW-1:0] addr;  // failing address for errors
  } vol_dma_evt_t;

  // ---------------------------------------------------------------------------
  // Parsed group record and channel estimate
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [MaxAnt-1:0][CovDiagW-1:0] cov_diag;
    logic [5:0][1:0][SampleW-1:0] cov_off;  // R01 R02 R03 R12 R13 R23, [1] Q [0] I
    logic [ExpW-1:0] exp_ch;
    logic [ExpW-1:0] exp_cov;
    logic [MaxSym-1:0][ExpW-1:0] exp_sym;
  } vol_grp_rec_t;

  typedef logic [1:0][SampleW-1:0] vol_cplx16_t;  // [1] Q, [0] I

  // Whitening matrix of one group, entry r (r + 1) / 2 + s holds W(r,s)
  typedef logic [WhitenEntries-1:0][1:0][WhitenCoefW-1:0] vol_whiten_t;

  // Prep command, seq to ingest: one group into one chbuf half
  typedef struct packed {
    vol_jobinfo_t job;
    logic half;
    logic [EstIdxW-1:0] n_est;
    logic [NscW-1:0] est_first;  // first estimate index of the group within the job
    logic last_group;
    vol_glob_t glob;
  } vol_prep_cmd_t;

  // Group header, ingest to gram to chol
  typedef struct packed {
    vol_jobinfo_t job;
    logic half;
    logic [EstIdxW-1:0] n_est;
    logic [N0MantW-1:0] n0_m;
    logic signed [N0ExpW-1:0] n0_e;
    logic clamp;
    logic [ExpW-1:0] exp_ch;
    logic [MaxSym-1:0][ExpW-1:0] exp_sym;
    logic [PivotFloorW-1:0] pivot_floor;
    logic poisoned;
  } vol_grp_hdr_t;

  // Channel estimate, ingest to gram
  typedef struct packed {
    logic half;
    logic [EstIdxW-1:0] est;
    logic last;  // last estimate of the group
    logic poisoned;
    logic [MaxAnt-1:0][MaxLayers-1:0][1:0][WhitenW-1:0] h;  // [r][l][IQ], whitened
  } vol_est_raw_t;

  // Scaled channel and loaded Gram, gram to chol
  typedef struct packed {
    logic half;
    logic [EstIdxW-1:0] est;
    logic last;
    logic poisoned;
    logic [MaxAnt-1:0][MaxLayers-1:0][1:0][HsW-1:0] hs;
    logic [MaxLayers-1:0][GW-1:0] g_diag;
    logic [5:0][1:0][GW-1:0] g_off;  // g01 g02 g03 g12 g13 g23, g_ij = sum conj(hs_ri) hs_rj
  } vol_gram_t;

  // Factor of one ordering, rows are depths
  typedef struct packed {
    logic [MaxLayers-1:0][LW-1:0] l_diag;
    logic [5:0][1:0][LW-1:0] l_off;  // l21 l31 l32 l41 l42 l43, row index first
    logic [MaxLayers-1:0][IsqW-1:0] inv_m;  // 1/l_ii mantissa
    logic [MaxLayers-1:0][IsqExpW-1:0] inv_e;  // 1/l_ii exponent
    logic [KappaW-1:0] kappa;  // U5.11 decision-feedback gain, exact mode Nt = 2
    logic [1:0][DfeW-1:0] dfe;  // kappa l_21 / l_22
    logic [IsqW-1:0] winv_m;  // reciprocal weight of the sliced layer, exact mode Nt = 2
    logic [IsqExpW-1:0] winv_e;
  } vol_factor_t;

  // One chbuf entry: everything detect needs of one estimate
  typedef struct packed {
    logic [MaxAnt-1:0][MaxLayers-1:0][1:0][HsW-1:0] hs;
    vol_factor_t [MaxOrders-1:0] fac;
    logic [MaxLayers-1:0][PivotW-1:0] pivot;
    logic [MaxLayers-1:0] erase;
    logic poisoned;
  } vol_est_t;

  // Per-group constants, stored with the chbuf half and read with every RE
  typedef struct packed {
    logic [N0MantW-1:0] n0_m;
    logic signed [N0ExpW-1:0] n0_e;
    logic [Mcq2W-1:0] mcq2;
    logic [KinW-1:0] k_in;
    logic [KoutW-1:0] k_out;
    logic [ExpW-1:0] exp_ch;
    logic [MaxSym-1:0][ExpW-1:0] exp_sym;
  } vol_grp_const_t;

  // Read of one chbuf entry by a detection unit, one per RE and port. The
  // flags copy the RE token, so that the buffer frees an entry after its last
  // read and a half after the last read of its group.
  typedef struct packed {
    logic half;
    logic [EstIdxW-1:0] est;
    logic last_sym;
    logic last_group;
  } vol_chb_rd_t;

  // Cycles from an accepted chbuf read to its response
  localparam int unsigned ChbReadLatency = 2;

  // Response of the matched-filter port: the scaled channel
  typedef struct packed {
    logic [MaxAnt-1:0][MaxLayers-1:0][1:0][HsW-1:0] hs;
    logic signed [N0ExpW-1:0] n0_e;
  } vol_chb_hs_t;

  // Response of the factor ports: every ordering's factor, the pivots and
  // the group constants
  typedef struct packed {
    vol_factor_t [MaxOrders-1:0] fac;
    logic [MaxLayers-1:0][PivotW-1:0] pivot;
    logic [MaxLayers-1:0] erase;
    vol_grp_const_t gconst;
  } vol_chb_fac_t;

  // Estimate write into chbuf, chol to chbuf
  typedef struct packed {
    logic half;
    logic [EstIdxW-1:0] est;
    logic last;
    vol_est_t entry;
  } vol_chb_wr_t;

  typedef struct packed {
    logic half;
    vol_grp_const_t gconst;
  } vol_chb_const_t;

  // ---------------------------------------------------------------------------
  // Detection stream
  // ---------------------------------------------------------------------------

  // RE token, seq to ingest
  typedef struct packed {
    vol_jobinfo_t job;
    logic half;
    logic [EstIdxW-1:0] est;
    logic [SymW-1:0] sym;
    logic [ReIdxW-1:0] re_idx;  // s * NSC + k within the job
    logic first_chunk;  // first RE of a group-symbol chunk
    logic last_chunk;  // last RE of a group-symbol chunk
    logic last_group;  // last RE of the group, releases the half
    logic last_sym;  // RE of the group's last symbol, the last read of its entry
    logic last_job;  // last RE of the job
  } vol_re_tok_t;

  // RE after ingest
  typedef struct packed {
    vol_re_tok_t tok;
    logic clip;
    logic poisoned;
    logic [MaxAnt-1:0][1:0][WhitenW-1:0] y;  // aligned to the channel exponent, whitened
  } vol_re_t;

  // RE fields that travel past the matched filter
  typedef struct packed {
    vol_re_tok_t tok;
    logic clip;
    logic poisoned;
  } vol_re_hdr_t;

  // RE with its matched-filter output
  typedef struct packed {
    vol_re_hdr_t re;
    logic [MaxLayers-1:0][1:0][BW-1:0] b;
  } vol_re_mf_t;

  // Per ordering results of substitution
  typedef struct packed {
    logic [MaxLayers-1:0][1:0][CW-1:0] c;  // by depth
    logic [MaxLayers-1:0][LabelW-1:0] nearest;  // label of the nearest point, by depth
    logic [1:0][ZW-1:0] z0;  // exact mode decision-feedback target
  } vol_order_sol_t;

  // RE ready for the lanes, mf to llr
  typedef struct packed {
    vol_re_hdr_t re;
    logic [MaxLayers-1:0] erase;
    vol_order_sol_t [MaxOrders-1:0] sol;
    logic [MaxOrders-1:0][MetricW-1:0] quad;  // quadratic part of the purge threshold, by ordering
    logic [MaxLayers-1:0][1:0][ShatW-1:0] xlin;  // linear mode estimate, by layer
    logic [MaxLayers-1:0][LinWeightW-1:0] gamma;  // linear mode weight m c_q^2 gamma, by layer, U12.12
  } vol_re_sol_t;

  // Per-RE cost tables by layer, axis and level
  typedef logic [MaxLayers-1:0][1:0][MaxLevels-1:0][MetricW-1:0] vol_cost_tab_t;

  // Slice thresholds T_1 .. T_15 of the sliced layer, per exact-mode ordering and axis
  localparam int unsigned SliceOrders = 2;
  typedef logic [SliceOrders-1:0][1:0][MaxLevels-2:0][ZW-1:0] vol_slice_tab_t;

  // Store slots of the tables of exact and linear REs, and the width of a
  // slot field, which also names the sixteen trellis contexts
  localparam int unsigned TabSlots = 8;
  localparam int unsigned TabSlotW = 4;
  localparam int unsigned TabIndexW = 3;

  // Unit whose store a table line goes to
  typedef enum logic [1:0] {
    TabDrive  = 2'd0,
    TabSweep  = 2'd1,
    TabLinear = 2'd2
  } vol_tab_dest_e;

  // Table line, llr cost stage to the store of the unit that reads it per pass.
  // A trellis line holds step pair INDEX: the pivots and partial sum factors of
  // its two steps, and the costs of layer INDEX. An exact or linear line holds
  // layer INDEX: its costs and, for the sweep, l_11, l_22, l_21 and the
  // decision-feedback slope of ordering INDEX.
  typedef struct packed {
    vol_tab_dest_e dest;
    logic [TabSlotW-1:0] slot;
    logic [TabIndexW-1:0] index;
    logic cost_valid;
    logic [1:0][MaxLevels-1:0][MetricW-1:0] cost;
    logic [1:0][LW-1:0] diag;
    logic [1:0][5:0][1:0][LW-1:0] fac;
    logic [1:0][DfeW-1:0] dfe;
  } vol_tab_line_t;

  // Slice thresholds of one exact-mode ordering, both axes, llr cost stage to the sweep
  typedef struct packed {
    logic [TabSlotW-1:0] slot;
    logic order;
    logic [1:0][MaxLevels-2:0][ZW-1:0] threshold;
  } vol_tab_slice_t;

  // Targets of every ordering and depth. Exact mode reads orderings 0 and 1
  // only, and linear mode none, so vol_llr keeps the other fields of those
  // modes in the same bits (vol_llr_exact_t, vol_llr_linear_t).
  typedef logic [MaxOrders-1:0][MaxLayers-1:0][1:0][CW-1:0] vol_llr_targets_t;
  localparam int unsigned LlrTargetsW = $bits(vol_llr_targets_t);

  // Targets field of an exact RE
  localparam int unsigned LlrExactW = SliceOrders * (MaxLayers * 2 * CW + 2 * ZW);
  typedef struct packed {
    logic [LlrTargetsW-LlrExactW-1:0] unused;
    logic [SliceOrders-1:0][1:0][ZW-1:0] z0;
    logic [SliceOrders-1:0][MaxLayers-1:0][1:0][CW-1:0] c;
  } vol_llr_exact_t;

  // Targets field of a linear RE, with the a priori bytes for its costs
  localparam int unsigned LlrLinearW = KinW + DataW + MaxLayers * (LinWeightW + 2 * ShatW);
  typedef struct packed {
    logic [LlrTargetsW-LlrLinearW-1:0] unused;
    logic [KinW-1:0] k_in;
    logic [MaxLayers*MaxBits-1:0][LlrW-1:0] prior;
    logic [MaxLayers-1:0][LinWeightW-1:0] gamma;  // U12.12, by layer
    logic [MaxLayers-1:0][1:0][ShatW-1:0] xlin;  // by layer
  } vol_llr_linear_t;

  // RE as vol_llr holds it until its record is written
  typedef struct packed {
    vol_re_hdr_t re;
    logic [MaxOrders-1:0][MaxLayers-1:0][LabelW-1:0] nearest;  // by ordering and depth
    logic [MaxOrders-1:0][MetricW-1:0] quad;
    vol_llr_targets_t c;
  } vol_llr_re_t;

  // RE record after the cost stage, llr to sweep and trellis. Its tables are
  // already in the store slot that SLOT names. Z0 repeats the decision-feedback
  // targets that an exact RE holds in C.
  typedef struct packed {
    vol_re_hdr_t re;
    logic [MaxLayers-1:0] erase;
    logic [TabSlotW-1:0] slot;
    logic [KoutW-1:0] k_out;
    vol_llr_targets_t c;  // by ordering and depth
    logic [SliceOrders-1:0][1:0][ZW-1:0] z0;
    logic [MaxOrders-1:0][MetricW-1:0] threshold;  // trellis purge threshold by ordering
  } vol_re_cost_t;

  // Lane pass header, broadcast to every lane
  typedef struct packed {
    logic [3:0] slot;  // RE slot id of the driver
    logic [OrderW-1:0] order;
    logic [LayerW-1:0] ref_layer;
    logic [1:0] depth;
    logic [3:0] pass;  // pass index within the depth
    logic final_pass;  // metrics are per reference label and go to the LLR unit
    logic last_pass;  // last final pass of the ordering
    logic keep_parent;  // parent + usat(distance + costs), else usat(parent + distance) + costs
    logic [1:0][CW-1:0] c;
    logic [MaxLevels-1:0][ProdW-1:0] ltab;  // l_ii times level j
    logic [1:0][MaxLevels-1:0][MetricW-1:0] cost;  // this depth's layer, [axis][level]
  } vol_pass_t;

  // Lane input, one per lane
  typedef struct packed {
    logic valid;
    logic [LevelW-1:0] lev_i;
    logic [LevelW-1:0] lev_q;
    logic [FinalW-1:0] parent;  // below 2^20 but at the depth-2 pass of exact mode
    logic [1:0][ProdW-1:0] part;  // partial sum of earlier depths
  } vol_lane_in_t;

  // Pass header of a trellis selection step
  typedef struct packed {
    logic first;  // first pass of the step
    logic last;  // last pass of the step
    logic [3:0] block_log2;  // log2 of the lanes of one state's block
    logic [4:0] pd;  // survivors per state
    logic [4:0] states;  // U
    logic purge_en;
    logic [MetricW-1:0] threshold;
  } vol_sel_head_t;

  // Survivor of a trellis step, in slot order state * Pd + rank
  typedef struct packed {
    logic valid;  // slot exists
    logic present;  // path present and not purged
    logic [MetricW-1:0] metric;
    logic [3:0] state;
    logic [11:0] index;  // index within the state's block, slot * V + sub-node
  } vol_surv_t;

  // Pass header of a trellis last-depth step
  typedef struct packed {
    logic first;
    logic last;
    vol_mod_e modulation;
    logic [4:0] states;
    logic purge_en;
    logic [MetricW-1:0] threshold;
  } vol_last_head_t;

  // RE context that the LLR output stage needs, with each final pass
  typedef struct packed {
    vol_re_tok_t tok;
    logic clip;
    logic poisoned;
    logic [MaxLayers-1:0] erase;
    logic [KoutW-1:0] k_out;
  } vol_llr_ctx_t;

  // ---------------------------------------------------------------------------
  // Helper functions
  // ---------------------------------------------------------------------------

  // Weight of an a priori byte, rnd(|la| K_in, 8)
  function automatic logic [PriorWeightW-1:0] prior_weight(logic [LlrW-1:0] la,
                                                           logic [KinW-1:0] k_in);
    logic [LlrW-1:0] magnitude;
    logic [LlrW+KinW-1:0] product;
    magnitude = la[LlrW-1] ? LlrW'(-la) : la;
    product   = (LlrW + KinW)'(magnitude) * (LlrW + KinW)'(k_in);
    return PriorWeightW'((product + (LlrW + KinW)'(128)) >> 8);
  endfunction

  // Bits per symbol
  function automatic logic [3:0] bits_per_sym(vol_mod_e modulation);
    return 4'(2 * (int'(modulation) + 1));
  endfunction

  // PAM levels per axis
  function automatic logic [4:0] levels_per_axis(vol_mod_e modulation);
    return 5'(1 << (int'(modulation) + 1));
  endfunction

  // Level index of one axis from its bits, c0 in bit 0 (b0 or b1), c1 in bit 1 (b2 or b3) and so on.
  // Level index j is the amplitude 2j - (L - 1), following the TS 38.211 mapping.
  function automatic logic [LevelW-1:0] axis_level(logic [3:0] axis_bits, vol_mod_e modulation);
    int n;
    int v;
    int amp;
    n = int'(modulation) + 1;
    v = 1;
    for (int k = 3; k >= 1; k--) begin
      if (k < n) begin
        v = (1 << (n - k)) - (axis_bits[k] ? -v : v);
      end
    end
    amp = axis_bits[0] ? -v : v;
    return LevelW'((amp + (1 << n) - 1) / 2);
  endfunction

  // Axis bits of every level, [modulation][level], inverse of axis_level
  typedef logic [3:0][MaxLevels-1:0][3:0] vol_level_bits_t;

  function automatic vol_level_bits_t level_bits_table();
    vol_level_bits_t tab;
    tab = '0;
    for (int mod = 0; mod < 4; mod++) begin
      for (int bits = 0; bits < (1 << (mod + 1)); bits++) begin
        tab[mod][axis_level(4'(bits), vol_mod_e'(mod))] = 4'(bits);
      end
    end
    return tab;
  endfunction

  localparam vol_level_bits_t LevelBits = level_bits_table();

  // Axis bits of a symbol label; label bit q-1 is b0
  function automatic logic [3:0] label_axis_bits(logic [LabelW-1:0] label, logic axis,
                                                 vol_mod_e modulation);
    logic [3:0] bits;
    int q;
    q = 2 * (int'(modulation) + 1);
    bits = '0;
    for (int i = 0; i < 4; i++) begin
      if (2 * i + int'(axis) < q) begin
        bits[i] = label[q-1-2*i-int'(axis)];
      end
    end
    return bits;
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
