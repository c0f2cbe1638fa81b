// Register reference model, cycle by cycle, written from the register map

`include "tro_defs.vh"

package csr_ref_pkg;

  localparam int Paths = `TRO_PATHS;
  localparam int Bundles = `TRO_BUNDLES;
  localparam int Vcs = `TRO_VCS;
  localparam int Nodes = `TRO_NODES;
  localparam int AddrW = `TRO_APB_ADDR_W;
  localparam int DataW = `TRO_APB_DATA_W;
  localparam int PathCounters = 15;
  localparam int BundleCounters = 5;
  localparam int RxCounters = 2;
  localparam int Decoders = `TRO_SOFT_DECODERS;
  localparam int IrqBits = 8;

  // Counter indices
  localparam int PathCorrected = 0;
  localparam int PathEscalated = 1;
  localparam int PathOverflow = 2;
  localparam int PathSoftOk = 3;
  localparam int PathSoftFail = 4;
  localparam int PathCrcError = 5;
  localparam int PathNakSent = 6;
  localparam int PathNakReceived = 7;
  localparam int PathReplay = 8;
  localparam int PathTimeout = 9;
  localparam int PathDown = 10;
  localparam int PathMismatch = 11;
  localparam int PathPowerTimeout = 12;
  localparam int PathFlitRx = 13;
  localparam int PathFlitTx = 14;
  localparam int BundleDuplicate = 0;
  localparam int BundleOverCredit = 1;
  localparam int BundleUnrouted = 2;
  localparam int BundleTimeoutDiscard = 3;
  localparam int BundleInitDiscard = 4;
  localparam int RxDeskewError = 0;
  localparam int RxLockLoss = 1;

  // Interrupt bits
  localparam int IrqOverCredit = 0;
  localparam int IrqUnrouted = 1;
  localparam int IrqBundleTimeout = 2;
  localparam int IrqPathDown = 3;
  localparam int IrqMismatch = 4;
  localparam int IrqPowerTimeout = 5;
  localparam int IrqInitDiscard = 6;
  localparam int IrqSaturated = 7;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [DataW-1:0] word_t;

  // Register map
  localparam addr_t AddrId = 12'h000;
  localparam addr_t AddrVersion = 12'h004;
  localparam addr_t AddrSizes = 12'h008;
  localparam addr_t AddrStoreSizes = 12'h00C;
  localparam addr_t AddrLeader = 12'h010;
  localparam addr_t AddrIrqRaw = 12'h014;
  localparam addr_t AddrIrqEnable = 12'h018;
  localparam addr_t AddrIrqStatus = 12'h01C;
  localparam addr_t AddrEscStatus = 12'h020;
  localparam addr_t AddrEscRefused = 12'h024;
  localparam addr_t AddrSoftStatus = 12'h028;
  localparam addr_t AddrPathCfg = 12'h040;
  localparam addr_t AddrPathStatus = 12'h060;
  localparam addr_t AddrRoute = 12'h080;
  localparam addr_t AddrReserve = 12'h0C0;
  localparam addr_t AddrBundleStatus = 12'h0E0;
  localparam addr_t AddrHealthCfg = 12'h100;
  localparam addr_t AddrDegrade = 12'h104;
  localparam addr_t AddrHealthDown = 12'h108;
  localparam addr_t AddrHealthHold = 12'h10C;
  localparam addr_t AddrLoad = 12'h110;
  localparam addr_t AddrParkHold = 12'h114;
  localparam addr_t AddrDrainLimit = 12'h118;
  localparam addr_t AddrBacklogLimit = 12'h11C;
  localparam addr_t AddrWeights = 12'h120;
  localparam addr_t AddrReplayTimeout = 12'h124;
  localparam addr_t AddrBundleTimeout = 12'h128;
  localparam addr_t AddrPowerTimeout = 12'h12C;
  localparam addr_t AddrWakeTimeout = 12'h130;
  localparam addr_t AddrRestartHoldoff = 12'h134;
  localparam addr_t AddrSilenceLimit = 12'h138;
  localparam addr_t AddrPathCnt = 12'h200;
  localparam addr_t AddrBundleCnt = 12'h400;
  localparam addr_t AddrPathQueue = 12'h500;
  localparam addr_t AddrBacklog = 12'h540;
  localparam addr_t AddrRxCnt = 12'h580;
  localparam int PathCntStride = 'h40;
  localparam int BundleCntStride = 'h20;

  // Identification values for the default parameters
  localparam word_t IdValue = 32'h5452_4C4C;
  localparam word_t VersionValue = 32'h0000_0100;
  localparam word_t SizesValue = 32'h0020_4248;
  localparam word_t StoreSizesValue = 32'h0100_0200;
  localparam word_t BundleStatusReset = 32'h0000_0100;

  // Fields that the hardware reads
  localparam word_t PathCfgMask = 32'h0000_0331;
  localparam word_t PathCfgEnable = 32'h0000_0001;
  localparam word_t PathCfgPlace = 32'h0000_0330;
  localparam word_t ReserveMask = 32'h0000_01FF;
  localparam word_t ReserveReset = 32'h0000_0010;
  localparam int ReorderWindow = `TRO_BSN_WINDOW;
  localparam int ReserveSumMax = `TRO_STORE_SLOTS - `TRO_PATHS - 1;
  localparam word_t CounterMax = 32'hFFFF_FFFF;

  // Register groups, for coverage and messages
  typedef enum int {
    GroupIdent,
    GroupLeader,
    GroupIrq,
    GroupPathCfg,
    GroupPathStatus,
    GroupRoute,
    GroupReserve,
    GroupBundleStatus,
    GroupSettings,
    GroupPathCnt,
    GroupBundleCnt,
    GroupEscStatus,
    GroupEscRefused,
    GroupSoftStatus,
    GroupPathQueue,
    GroupBacklog,
    GroupRxCnt,
    GroupUnmapped,
    GroupCount
  } group_e;

  // Reasons for PSLVERR
  typedef enum int {
    ErrorNone,
    ErrorUnmapped,
    ErrorUnaligned,
    ErrorPlaceNotDown,
    ErrorPlacePending,
    ErrorPlaceTaken,
    ErrorReserveZero,
    ErrorReserveWindow,
    ErrorReserveSum,
    ErrorZeroSetting,
    ErrorCount
  } error_e;

  // A written zero in any refused field refuses the whole write
  typedef struct packed {
    addr_t                 address;
    word_t                 mask;
    word_t                 reset_value;
    logic [2:0][DataW-1:0] refuse_zero;
    word_t                 unclear_zero;
  } setting_t;

  // Weights, timeouts, hold times, DRAIN_LIMIT, RESTART_HOLDOFF and
  // SILENCE_LIMIT refuse zero, and HEALTH_DOWN.TIMEOUTS takes it. A field
  // that the map named neither way would go in unclear_zero, where the bench
  // takes either answer and counts what it saw.
  localparam int Settings = 17;
  localparam setting_t SettingTable[Settings] = '{
      '{AddrLeader, 32'h0000_000F, 32'h0000_0000, '{32'h0, 32'h0, 32'h0}, 32'h0},
      '{AddrIrqEnable, 32'h0000_00FF, 32'h0000_0000, '{32'h0, 32'h0, 32'h0}, 32'h0},
      '{
          AddrHealthCfg,
          32'hFFFF_FF0F,
          32'h4020_1006,
          '{32'h0000_FF00, 32'h00FF_0000, 32'hFF00_0000},
          32'h0
      },
      '{AddrDegrade, 32'hFFFF_FFFF, 32'h0020_0040, '{32'h0, 32'h0, 32'h0}, 32'h0},
      '{AddrHealthDown, 32'h000F_FFFF, 32'h0004_4000, '{32'h0, 32'h0, 32'h0}, 32'h0},
      '{AddrHealthHold, 32'h000F_FFFF, 32'h0000_0400, '{32'h000F_FFFF, 32'h0, 32'h0}, 32'h0},
      '{AddrLoad, 32'h0000_FFFF, 32'h0000_5028, '{32'h0, 32'h0, 32'h0}, 32'h0},
      '{AddrParkHold, 32'h0000_00FF, 32'h0000_0004, '{32'h0000_00FF, 32'h0, 32'h0}, 32'h0},
      '{AddrDrainLimit, 32'h000F_FFFF, 32'h0000_1000, '{32'h000F_FFFF, 32'h0, 32'h0}, 32'h0},
      '{AddrBacklogLimit, 32'h0000_03FF, 32'h0000_0040, '{32'h0, 32'h0, 32'h0}, 32'h0},
      '{AddrWeights, 32'h0000_1F1F, 32'h0000_0110, '{32'h0000_001F, 32'h0000_1F00, 32'h0}, 32'h0},
      '{AddrReplayTimeout, 32'h0000_FFFF, 32'h0000_04B0, '{32'h0000_FFFF, 32'h0, 32'h0}, 32'h0},
      '{AddrBundleTimeout, 32'h00FF_FFFF, 32'h0001_0000, '{32'h00FF_FFFF, 32'h0, 32'h0}, 32'h0},
      '{AddrPowerTimeout, 32'h000F_FFFF, 32'h0000_2000, '{32'h000F_FFFF, 32'h0, 32'h0}, 32'h0},
      '{AddrWakeTimeout, 32'h000F_FFFF, 32'h0000_8000, '{32'h000F_FFFF, 32'h0, 32'h0}, 32'h0},
      '{AddrRestartHoldoff, 32'h000F_FFFF, 32'h0000_0400, '{32'h000F_FFFF, 32'h0, 32'h0}, 32'h0},
      '{AddrSilenceLimit, 32'h0000_03FF, 32'h0000_0200, '{32'h0000_03FF, 32'h0, 32'h0}, 32'h0}
  };

  // Where an address lands
  typedef struct {
    group_e group;
    int     index;
    int     sub;
  } place_t;

  // Expected outcome of one access
  typedef struct {
    bit     error_known;
    bit     error;
    error_e reason;
    word_t  data;
    word_t  known;
  } answer_t;

  class csr_ref_model;

    // Register state
    word_t setting[Settings];
    word_t path_cfg[Paths];
    word_t route[Nodes];
    word_t reserve[Bundles][Vcs];
    word_t path_cnt[Paths][PathCounters];
    word_t bundle_cnt[Bundles][BundleCounters];
    word_t rx_cnt[Paths][RxCounters];
    word_t esc_refused;
    logic [IrqBits-1:0] irq_raw;
    logic [IrqBits-1:0] irq_raw_known;
    bit irq_reg;
    bit irq_reg_known;

    // Hardware inputs of the current cycle, set by the bench
    word_t path_status[Paths];
    bit path_pending[Paths];
    word_t bundle_status[Bundles];
    word_t esc_status;
    word_t soft_status[Decoders];
    word_t path_queue[Paths];
    word_t backlog[Bundles][Vcs];
    longint unsigned path_increment[Paths][PathCounters];
    longint unsigned bundle_increment[Bundles][BundleCounters];
    longint unsigned rx_increment[Paths][RxCounters];
    longint unsigned esc_increment;
    logic [IrqBits-1:0] irq_event;

    // Writes that meet hardware updates, applied at the clock edge
    bit pending_write = 1'b0;
    addr_t pending_address = '0;
    word_t pending_data = '0;
    logic [IrqBits-1:0] pending_clear = '0;
    bit pending_count_write = 1'b0;
    group_e pending_count_group = GroupPathCnt;
    int pending_count_index = 0;
    int pending_count_sub = 0;
    word_t pending_count_value = '0;

    // Saturations whose interrupt the specification leaves open
    int unclear_saturation_seen;

    function new();
      reset();
      clear_inputs();
      unclear_saturation_seen = 0;
    endfunction

    function void reset();
      for (int i = 0; i < Settings; i++) setting[i] = SettingTable[i].reset_value;
      for (int p = 0; p < Paths; p++) path_cfg[p] = '0;
      for (int n = 0; n < Nodes; n++) route[n] = '0;
      for (int b = 0; b < Bundles; b++) for (int v = 0; v < Vcs; v++) reserve[b][v] = ReserveReset;
      for (int p = 0; p < Paths; p++) for (int i = 0; i < PathCounters; i++) path_cnt[p][i] = '0;
      for (int b = 0; b < Bundles; b++)
      for (int i = 0; i < BundleCounters; i++) bundle_cnt[b][i] = '0;
      for (int p = 0; p < Paths; p++) for (int i = 0; i < RxCounters; i++) rx_cnt[p][i] = '0;
      esc_refused = '0;
      irq_raw = '0;
      irq_raw_known = '1;
      pending_write = 1'b0;
      pending_clear = '0;
      pending_count_write = 1'b0;
      irq_reg = 1'b0;
      irq_reg_known = 1'b1;
    endfunction

    function void clear_inputs();
      for (int p = 0; p < Paths; p++) begin
        path_status[p]  = '0;
        path_pending[p] = 1'b0;
        path_queue[p]   = '0;
        for (int i = 0; i < PathCounters; i++) path_increment[p][i] = 0;
        for (int i = 0; i < RxCounters; i++) rx_increment[p][i] = 0;
      end
      for (int b = 0; b < Bundles; b++) begin
        bundle_status[b] = BundleStatusReset;
        for (int i = 0; i < BundleCounters; i++) bundle_increment[b][i] = 0;
        for (int v = 0; v < Vcs; v++) backlog[b][v] = '0;
      end
      esc_status = '0;
      for (int d = 0; d < Decoders; d++) soft_status[d] = '0;
      esc_increment = 0;
      irq_event = '0;
    endfunction

    // Address decode
    function place_t locate(input addr_t address);
      place_t place;
      int word;
      int offset;
      place.group = GroupUnmapped;
      place.index = 0;
      place.sub = 0;
      word = int'(address);
      if (address[1:0] != 2'b00) return place;
      if (word <= int'(AddrStoreSizes)) begin
        place.group = GroupIdent;
        place.index = word / 4;
      end else if (word == int'(AddrLeader)) begin
        place.group = GroupLeader;
      end else if (word >= int'(AddrIrqRaw) && word <= int'(AddrIrqStatus)) begin
        place.group = GroupIrq;
        place.index = (word - int'(AddrIrqRaw)) / 4;
      end else if (word == int'(AddrEscStatus)) begin
        place.group = GroupEscStatus;
      end else if (word == int'(AddrEscRefused)) begin
        place.group = GroupEscRefused;
      end else if (word >= int'(AddrSoftStatus) && word < int'(AddrSoftStatus) + 4 * Decoders) begin
        place.group = GroupSoftStatus;
        place.index = (word - int'(AddrSoftStatus)) / 4;
      end else if (word >= int'(AddrPathQueue) && word < int'(AddrPathQueue) + 4 * Paths) begin
        place.group = GroupPathQueue;
        place.index = (word - int'(AddrPathQueue)) / 4;
      end else if (word >= int'(AddrBacklog) && word < int'(AddrBacklog) + 4 * Vcs * Bundles) begin
        offset = word - int'(AddrBacklog);
        place.group = GroupBacklog;
        place.index = offset / (4 * Vcs);
        place.sub = (offset / 4) % Vcs;
      end else if (word >= int'(AddrRxCnt) && word < int'(AddrRxCnt) + 4 * RxCounters * Paths) begin
        offset = word - int'(AddrRxCnt);
        place.group = GroupRxCnt;
        place.index = offset / (4 * RxCounters);
        place.sub = (offset / 4) % RxCounters;
      end else if (word >= int'(AddrPathCfg) && word < int'(AddrPathCfg) + 4 * Paths) begin
        place.group = GroupPathCfg;
        place.index = (word - int'(AddrPathCfg)) / 4;
      end else if (word >= int'(AddrPathStatus) && word < int'(AddrPathStatus) + 4 * Paths) begin
        place.group = GroupPathStatus;
        place.index = (word - int'(AddrPathStatus)) / 4;
      end else if (word >= int'(AddrRoute) && word < int'(AddrRoute) + 4 * Nodes) begin
        place.group = GroupRoute;
        place.index = (word - int'(AddrRoute)) / 4;
      end else if (word >= int'(AddrReserve) && word < int'(AddrReserve) + 4 * Vcs * Bundles) begin
        offset = word - int'(AddrReserve);
        place.group = GroupReserve;
        place.index = offset / (4 * Vcs);
        place.sub = (offset / 4) % Vcs;
      end else if (word >= int'(AddrBundleStatus) &&
                   word < int'(AddrBundleStatus) + 4 * Bundles) begin
        place.group = GroupBundleStatus;
        place.index = (word - int'(AddrBundleStatus)) / 4;
      end else if (word >= int'(AddrPathCnt) &&
                   word < int'(AddrPathCnt) + PathCntStride * Paths) begin
        offset = word - int'(AddrPathCnt);
        if (offset % PathCntStride < 4 * PathCounters) begin
          place.group = GroupPathCnt;
          place.index = offset / PathCntStride;
          place.sub   = (offset % PathCntStride) / 4;
        end
      end else if (word >= int'(AddrBundleCnt) &&
                   word < int'(AddrBundleCnt) + BundleCntStride * Bundles) begin
        offset = word - int'(AddrBundleCnt);
        if (offset % BundleCntStride < 4 * BundleCounters) begin
          place.group = GroupBundleCnt;
          place.index = offset / BundleCntStride;
          place.sub   = (offset % BundleCntStride) / 4;
        end
      end else begin
        for (int i = 0; i < Settings; i++) begin
          if (address == SettingTable[i].address) begin
            place.group = GroupSettings;
            place.index = i;
          end
        end
      end
      return place;
    endfunction

    function int setting_index(input addr_t address);
      for (int i = 0; i < Settings; i++) if (address == SettingTable[i].address) return i;
      return -1;
    endfunction

    // Read value of a register in the current cycle
    function answer_t read(input addr_t address);
      answer_t answer;
      place_t  place;
      place = locate(address);
      answer.error_known = 1'b1;
      answer.error = 1'b0;
      answer.reason = ErrorNone;
      answer.data = '0;
      answer.known = '1;
      case (place.group)
        GroupIdent: begin
          case (place.index)
            0: answer.data = IdValue;
            1: answer.data = VersionValue;
            2: answer.data = SizesValue;
            default: answer.data = StoreSizesValue;
          endcase
        end
        GroupLeader, GroupSettings: answer.data = setting[setting_index(address)];
        GroupIrq: begin
          case (place.index)
            0: begin
              answer.data  = 32'(irq_raw);
              answer.known = ~32'(IrqBits'(~irq_raw_known));
            end
            1: answer.data = setting[setting_index(address)];
            2: begin
              answer.data  = 32'(irq_raw & irq_enable());
              answer.known = ~32'(IrqBits'(~irq_raw_known & irq_enable()));
            end
            default: begin
              answer.error  = 1'b1;
              answer.reason = ErrorUnmapped;
            end
          endcase
        end
        GroupPathCfg: answer.data = path_cfg[place.index];
        GroupPathStatus: begin
          answer.data = path_status[place.index];
        end
        GroupRoute: answer.data = route[place.index];
        GroupReserve: answer.data = reserve[place.index][place.sub];
        GroupBundleStatus: begin
          answer.data = bundle_status[place.index];
        end
        GroupPathCnt: answer.data = path_cnt[place.index][place.sub];
        GroupBundleCnt: answer.data = bundle_cnt[place.index][place.sub];
        GroupEscStatus: answer.data = esc_status;
        GroupEscRefused: answer.data = esc_refused;
        GroupSoftStatus: answer.data = soft_status[place.index];
        GroupPathQueue: answer.data = path_queue[place.index];
        GroupBacklog: answer.data = backlog[place.index][place.sub];
        GroupRxCnt: answer.data = rx_cnt[place.index][place.sub];
        default: begin
          answer.error  = 1'b1;
          answer.reason = address[1:0] != 2'b00 ? ErrorUnaligned : ErrorUnmapped;
        end
      endcase
      if (answer.error) answer.data = '0;
      return answer;
    endfunction

    function logic [IrqBits-1:0] irq_enable();
      return setting[setting_index(AddrIrqEnable)][IrqBits-1:0];
    endfunction

    // PSLVERR of a write in the current cycle, and its reason
    function answer_t check_write(input addr_t address, input word_t data);
      answer_t answer;
      place_t place;
      int sum;
      word_t value;
      answer = read(address);
      answer.data = '0;
      answer.known = '1;
      if (answer.error) return answer;
      place = locate(address);
      case (place.group)
        GroupPathCfg: begin
          value = data & PathCfgMask;
          if ((value & PathCfgPlace) != (path_cfg[place.index] & PathCfgPlace) &&
              path_status[place.index][2:0] != `TRO_PSTATE_DOWN) begin
            answer.error  = 1'b1;
            answer.reason = ErrorPlaceNotDown;
          end else if ((value & PathCfgPlace) != (path_cfg[place.index] & PathCfgPlace) &&
                       path_pending[place.index]) begin
            answer.error  = 1'b1;
            answer.reason = ErrorPlacePending;
          end else if (value[0]) begin
            for (int q = 0; q < Paths; q++) begin
              if (q != place.index && path_cfg[q][0] &&
                  (path_cfg[q] & PathCfgPlace) == (value & PathCfgPlace)) begin
                answer.error  = 1'b1;
                answer.reason = ErrorPlaceTaken;
              end
            end
          end
        end
        GroupReserve: begin
          value = data & ReserveMask;
          sum   = 0;
          for (int b = 0; b < Bundles; b++)
          for (int v = 0; v < Vcs; v++)
          if (b != place.index || v != place.sub) sum += int'(reserve[b][v]);
          sum += int'(value);
          if (value == 0) begin
            answer.error  = 1'b1;
            answer.reason = ErrorReserveZero;
          end else if (value > ReorderWindow) begin
            answer.error  = 1'b1;
            answer.reason = ErrorReserveWindow;
          end else if (sum > ReserveSumMax) begin
            answer.error  = 1'b1;
            answer.reason = ErrorReserveSum;
          end
        end
        GroupLeader, GroupSettings, GroupIrq: begin
          if (!(place.group == GroupIrq && place.index != 1)) begin
            setting_t entry;
            entry = SettingTable[setting_index(address)];
            foreach (entry.refuse_zero[f]) begin
              if (entry.refuse_zero[f] != 0 && (data & entry.refuse_zero[f]) == 0) begin
                answer.error  = 1'b1;
                answer.reason = ErrorZeroSetting;
              end
            end
            if (!answer.error && entry.unclear_zero != 0 && (data & entry.unclear_zero) == 0)
              answer.error_known = 1'b0;
          end
        end
        default: ;
      endcase
      return answer;
    endfunction

    // A write that completes in this cycle lands at the coming edge. The bench
    // decides whether it was refused, because some refusals are open in the
    // specification.
    function void write(input addr_t address, input word_t data, input bit refused);
      if (refused) return;
      pending_write = 1'b1;
      pending_address = address;
      pending_data = data;
    endfunction

    function void apply_write(input addr_t address, input word_t data);
      place_t place;
      place = locate(address);
      case (place.group)
        GroupLeader, GroupSettings: begin
          int i;
          i = setting_index(address);
          setting[i] = data & SettingTable[i].mask;
        end
        GroupIrq: begin
          if (place.index == 1) begin
            setting[setting_index(address)] = data & SettingTable[setting_index(address)].mask;
          end else if (place.index == 2) begin
            pending_clear = data[IrqBits-1:0];
          end
        end
        GroupPathCfg: path_cfg[place.index] = data & PathCfgMask;
        GroupRoute: route[place.index] = data & 32'h0000_0103;
        GroupReserve: reserve[place.index][place.sub] = data & ReserveMask;
        GroupPathCnt, GroupBundleCnt, GroupRxCnt, GroupEscRefused: begin
          pending_count_write = 1'b1;
          pending_count_group = place.group;
          pending_count_index = place.index;
          pending_count_sub = place.sub;
          pending_count_value = data;
        end
        default: ;
      endcase
    endfunction

    // One counter across the edge. Returns the saturation finding:
    // 0 none, 1 reached by increments, 2 a case the map leaves open.
    function int count(inout word_t value, input longint unsigned increment, input bit written,
                       input word_t written_value);
      longint unsigned base;
      longint unsigned next;
      int finding;
      base = written ? longint'(written_value) : longint'(value);
      next = base + increment;
      if (next > longint'(CounterMax)) next = longint'(CounterMax);
      finding = 0;
      if (next == longint'(CounterMax)) begin
        if (!written && increment != 0 && base < longint'(CounterMax)) finding = 1;
        else if (written || increment != 0) finding = 2;
      end
      value = word_t'(next);
      return finding;
    endfunction

    // Clock edge: irq register, counters and interrupt status
    function void clock();
      logic [IrqBits-1:0] status;
      logic [IrqBits-1:0] unknown;
      logic [IrqBits-1:0] set_bits;
      bit saturated_definite;
      bit saturated_unclear;
      int finding;

      // irq follows IRQ_STATUS one cycle later
      status = irq_raw & irq_enable();
      unknown = ~irq_raw_known & irq_enable();
      irq_reg = |(status & irq_raw_known);
      irq_reg_known = irq_reg || unknown == 0;

      if (pending_write) apply_write(pending_address, pending_data);
      pending_write = 1'b0;

      saturated_definite = 1'b0;
      saturated_unclear = 1'b0;
      for (int p = 0; p < Paths; p++) begin
        for (int i = 0; i < PathCounters; i++) begin
          bit written;
          written = pending_count_write && pending_count_group == GroupPathCnt &&
              pending_count_index == p && pending_count_sub == i;
          finding = count(path_cnt[p][i], path_increment[p][i], written, pending_count_value);
          saturated_definite |= finding == 1;
          saturated_unclear |= finding == 2;
        end
      end
      for (int b = 0; b < Bundles; b++) begin
        for (int i = 0; i < BundleCounters; i++) begin
          bit written;
          written = pending_count_write && pending_count_group == GroupBundleCnt &&
              pending_count_index == b && pending_count_sub == i;
          finding = count(bundle_cnt[b][i], bundle_increment[b][i], written, pending_count_value);
          saturated_definite |= finding == 1;
          saturated_unclear |= finding == 2;
        end
      end
      for (int p = 0; p < Paths; p++) begin
        for (int i = 0; i < RxCounters; i++) begin
          bit written;
          written = pending_count_write && pending_count_group == GroupRxCnt &&
              pending_count_index == p && pending_count_sub == i;
          finding = count(rx_cnt[p][i], rx_increment[p][i], written, pending_count_value);
          saturated_definite |= finding == 1;
          saturated_unclear |= finding == 2;
        end
      end
      begin
        bit written;
        written = pending_count_write && pending_count_group == GroupEscRefused;
        finding = count(esc_refused, esc_increment, written, pending_count_value);
        saturated_definite |= finding == 1;
        saturated_unclear |= finding == 2;
      end

      // Set wins over a clear of the same bit
      set_bits = irq_event;
      set_bits[IrqSaturated] = saturated_definite;
      irq_raw = (irq_raw & ~pending_clear) | set_bits;
      irq_raw_known = irq_raw_known | pending_clear | set_bits;
      if (saturated_unclear && !saturated_definite && !(irq_raw[IrqSaturated] &&
                                                        irq_raw_known[IrqSaturated])) begin
        irq_raw_known[IrqSaturated] = 1'b0;
        unclear_saturation_seen++;
      end

      pending_clear = '0;
      pending_count_write = 1'b0;
    endfunction

    // What the slave showed for bits the model could not tell
    function void learn_irq_raw(input logic [IrqBits-1:0] seen, input logic [IrqBits-1:0] bits);
      logic [IrqBits-1:0] take;
      take = bits & ~irq_raw_known;
      irq_raw = (irq_raw & ~take) | (seen & take);
      irq_raw_known |= take;
    endfunction

    // Configuration fields as the hardware should see them
    function word_t field(input addr_t address, input word_t mask);
      word_t value;
      int shift;
      value = setting[setting_index(address)] & mask;
      shift = 0;
      while (shift < DataW && !mask[shift]) shift++;
      return value >> shift;
    endfunction

  endclass

endpackage
