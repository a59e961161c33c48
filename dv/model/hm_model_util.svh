// Formats, time base and register map of the reference model.

localparam int unsigned NumPhases = 16;
localparam int unsigned SlotCycles = 32;
localparam int unsigned PeriodCycles = 512;
localparam longint BalanceMin = -(longint'(1) << 23);  // 24-bit signed range of the balance terms
localparam longint BalanceMax = (longint'(1) << 23) - 1;

// DUTY LIMIT, 18-BIT FORMAT
function automatic int unsigned hm_duty_limit(int unsigned max_on, int unsigned min_off);
  int unsigned cycles;
  int unsigned steps;
  cycles = (max_on < PeriodCycles - min_off) ? max_on : PeriodCycles - min_off;
  steps  = cycles * 32;
  if (steps > 16383) steps = 16383;
  return steps * 16;
endfunction

function automatic bit [15:0] hm_active(int unsigned nph);
  bit [15:0] mask;
  int unsigned shed;
  shed = 4 - nph;
  for (int unsigned p = 0; p < NumPhases; p++) mask[p] = ((p >> shed) << shed) == p;
  return mask;
endfunction

// Minimum pulse P in fine steps
function automatic int unsigned hm_min_pulse(int unsigned min_on, int unsigned max_on);
  int unsigned cycles;
  cycles = (min_on == 0) ? 1 : min_on;
  if (max_on < cycles) cycles = max_on;
  return cycles * 32;
endfunction

function automatic longint hm_clamp(longint x, longint lo, longint hi);
  if (x < lo) return lo;
  if (x > hi) return hi;
  return x;
endfunction

// Floor division by a power of two, for signed values.
function automatic longint hm_asr(longint x, int unsigned n);
  return x >>> n;
endfunction

// IIR average of the sensing telemetry
function automatic longint hm_average(longint acc, longint x, int unsigned shift);
  return acc - (acc >>> shift) + (x <<< (15 - shift));
endfunction

// TIME BASE OF ONE CYCLE
typedef struct {
  int unsigned cycle;
  int unsigned slot;
  int unsigned depth;              // shed depth s
  int unsigned window_slots;
  bit          slot_start;
  bit          period_start;
  bit          period_last;        // last cycle of the period
  bit          window_start;
  bit          window_last;
  bit          last_window_start;
  int unsigned designated;         // designated phase
  int unsigned remaining;          // cycles to the next window start
} hm_time_t;

function automatic hm_time_t hm_time(int unsigned cycle, int unsigned slot, int unsigned nph);
  hm_time_t t;
  int unsigned position;
  t.cycle = cycle;
  t.slot = slot;
  t.depth = 4 - nph;
  t.window_slots = 1 << t.depth;
  t.slot_start = cycle == 0;
  t.period_start = cycle == 0 && slot == 0;
  t.period_last = cycle == SlotCycles - 1 && slot == NumPhases - 1;
  t.window_start = cycle == 0 && (slot % t.window_slots) == 0;
  t.window_last = cycle == SlotCycles - 1 && (slot % t.window_slots) == t.window_slots - 1;
  t.last_window_start = cycle == 0 && slot == NumPhases - t.window_slots;
  t.designated = (slot >> t.depth) << t.depth;
  position = (slot % t.window_slots) * SlotCycles + cycle;
  t.remaining = t.window_slots * SlotCycles - position;
  return t;
endfunction

// Edge phase of a decision: the designated phase of the next cycle, or at
// k = 0 with four or more phases the head of its window, the next active phase
function automatic int unsigned hm_edge(int unsigned designated, int unsigned depth,
                                        int unsigned k);
  if (k == 0 && depth <= 2) return (designated + (1 << depth)) % NumPhases;
  return designated;
endfunction

// Rotation distance of phase p from the designated phase at depth s
function automatic int unsigned hm_rel(int unsigned p, int unsigned designated, int unsigned depth);
  return ((p + NumPhases - designated) % NumPhases) >> depth;
endfunction

// REGISTER MAP
typedef enum int {
  ACC_NONE,
  ACC_RW,
  ACC_RO,
  ACC_W1C,
  ACC_WO
} hm_access_e;

function automatic hm_access_e hm_reg_access(int unsigned addr);
  int unsigned a;
  a = addr & 12'hFFC;
  case (a)
    'h000, 'h00C, 'h038, 'h03C, 'h07C, 'h080, 'h10C, 'h118, 'h11C, 'h200, 'h204, 'h208:
    return ACC_RO;
    'h004, 'h010, 'h014, 'h018, 'h01C, 'h020, 'h030, 'h034, 'h040, 'h050, 'h054, 'h058,
        'h05C, 'h060, 'h064, 'h068, 'h06C, 'h070, 'h074, 'h078, 'h100, 'h104, 'h110, 'h114,
        'h124:
    return ACC_RW;
    'h108, 'h120: return ACC_W1C;
    'h008, 'h33C: return ACC_WO;
    default: ;
  endcase
  if (a >= 'h180 && a <= 'h1BC) return ACC_RW;
  if (a >= 'h240 && a <= 'h2BC) return ACC_RO;
  if (a >= 'h300 && a <= 'h314) return ACC_RO;
  return ACC_NONE;
endfunction

// Writable bits of each register
function automatic bit [31:0] hm_reg_mask(int unsigned addr);
  int unsigned a;
  a = addr & 12'hFFC;
  if (a >= 'h180 && a <= 'h1BC) return 32'h03FF_00FF;
  case (a)
    'h004: return 32'h0000_0003;
    'h008: return 32'h0000_0001;
    'h010: return 32'h0000_0007;
    'h014: return 32'h03FF_1F1F;
    'h018: return 32'h0000_FFFF;
    'h01C: return 32'h0000_3FF1;
    'h020: return 32'h0000_0001;
    'h030: return 32'h0000_0FFF;
    'h034: return 32'h0FFF_0FFF;
    'h040: return 32'h0000_FFFF;
    'h050, 'h054, 'h058, 'h060, 'h064, 'h068: return 32'h0000_FFFF;
    'h05C, 'h06C: return 32'h0000_0007;
    'h070: return 32'h0000_0FFF;
    'h074: return 32'h03FF_03FF;
    'h078: return 32'h0003_FFFF;
    'h100, 'h104, 'h108: return 32'h0000_003F;
    'h110: return 32'h0FFF_0FFF;
    'h114: return 32'h00FF_07FF;
    'h120, 'h124: return 32'h0000_00FF;
    'h33C: return 32'h0000_003F;
    default: return 32'h0;
  endcase
endfunction

function automatic string hm_reg_name(int unsigned addr);
  int unsigned a;
  a = addr & 12'hFFC;
  if (a >= 'h180 && a <= 'h1BC) return $sformatf("CAL%0d", (a - 'h180) / 4);
  if (a >= 'h240 && a <= 'h27C) return $sformatf("I_PHASE_AVG%0d", (a - 'h240) / 4);
  if (a >= 'h280 && a <= 'h2BC) return $sformatf("TRIM%0d", (a - 'h280) / 4);
  case (a)
    'h000:   return "ID";
    'h004:   return "CTRL";
    'h008:   return "APPLY";
    'h00C:   return "STATUS";
    'h010:   return "PHASES";
    'h014:   return "TIMING";
    'h018:   return "LOADLINE";
    'h01C:   return "BALANCE";
    'h020:   return "BANK";
    'h030:   return "VADC_CENTER";
    'h034:   return "VLIMIT";
    'h038:   return "TARGET";
    'h03C:   return "RAMP";
    'h040:   return "SENSE_CFG";
    'h050:   return "KP0";
    'h054:   return "KI0";
    'h058:   return "KD0";
    'h05C:   return "DFILT0";
    'h060:   return "KP1";
    'h064:   return "KI1";
    'h068:   return "KD1";
    'h06C:   return "DFILT1";
    'h070:   return "BOOST_CFG";
    'h074:   return "BOOST_TIME";
    'h078:   return "MANUAL_DUTY";
    'h07C:   return "DUTY";
    'h080:   return "COMP_DUTY";
    'h100:   return "FAULT_EN";
    'h104:   return "FAULT_ACT";
    'h108:   return "FAULT_STS";
    'h10C:   return "FAULT_RAW";
    'h110:   return "OVUV";
    'h114:   return "OC_CFG";
    'h118:   return "STAGE_PHASES";
    'h11C:   return "OC_PHASES";
    'h120:   return "IRQ_STS";
    'h124:   return "IRQ_EN";
    'h200:   return "V_AVG";
    'h204:   return "I_TOTAL";
    'h208:   return "I_TOTAL_AVG";
    'h300:   return "CNT_OC_TRUNC";
    'h304:   return "CNT_BOOST";
    'h308:   return "CNT_RUNT";
    'h30C:   return "CNT_LIMIT";
    'h310:   return "CNT_DROP";
    'h314:   return "CNT_CLIP";
    'h33C:   return "CNT_CLEAR";
    default: return $sformatf("0x%03h", a);
  endcase
endfunction

// Reset value of every mapped register, independent of the model state
function automatic bit [31:0] hm_reg_reset(int unsigned addr);
  int unsigned a;
  a = addr & 12'hFFC;
  if (a >= 'h180 && a <= 'h1BC) return 32'h0100_0000;
  case (a)
    'h000:   return 32'h484D_0101;
    'h00C:   return 32'h0000_0004;
    'h010:   return 32'h0000_0004;
    'h014:   return 32'h0200_0202;
    'h01C:   return 32'h0000_1060;
    'h030:   return 32'h0000_0BB8;
    'h034:   return 32'h0FA0_0000;
    'h040:   return 32'h0000_0044;
    'h070:   return 32'h0000_0FFF;
    'h074:   return 32'h0200_0040;
    'h100:   return 32'h0000_000D;
    'h110:   return 32'h0E10_0000;
    'h114:   return 32'h0004_03FF;
    default: return 32'h0;
  endcase
endfunction
