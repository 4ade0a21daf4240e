// =============================================================================
// ak_model_dpi.svh : DPI imports of the reference model
// =============================================================================

`ifndef AK_MODEL_DPI_SVH
`define AK_MODEL_DPI_SVH

// -----------------------------------------------------------------------------
// Verdicts
// -----------------------------------------------------------------------------
// Every checking call returns 0 on a match and 1 on a mismatch. The text of the
// last mismatch is read with ak_model_error().

// -----------------------------------------------------------------------------
// Life cycle and options
// -----------------------------------------------------------------------------

// Block reset: control state cleared, ITCM, DTCM and banks kept
import "DPI-C" function void ak_model_reset();

// Named option, such as "check_pick" (0 or 1) or "units_built" (bit mask)
import "DPI-C" function void ak_model_option(
  input string name,
  input int value
);

// Current cycle count, used for rearm, done, TIME and the pick order
import "DPI-C" function void ak_model_set_time(input int unsigned now);

// Text of the last mismatch
import "DPI-C" function string ak_model_error();

// -----------------------------------------------------------------------------
// Memories and registers
// -----------------------------------------------------------------------------

// Backdoor word write in the 20-bit map (ITCM, DTCM or bank)
import "DPI-C" function void ak_model_load_word(
  input int unsigned addr,
  input int unsigned data
);

// Backdoor word read in the 20-bit map
import "DPI-C" function int unsigned ak_model_read_word(input int unsigned addr);

// Zero for a bank word that a killed job may have written
import "DPI-C" function int ak_model_word_known(input int unsigned addr);

// APB write as the DUT took it; returns the expected PSLVERR
import "DPI-C" function int ak_model_apb_write(
  input int unsigned addr,
  input int unsigned data,
  input int unsigned strobe
);

// APB read; returns the expected PSLVERR, or 2 when the data is volatile
import "DPI-C" function int ak_model_apb_read(
  input  int unsigned addr,
  output int unsigned data
);

// -----------------------------------------------------------------------------
// Controller
// -----------------------------------------------------------------------------

// One retire_t record, in trace order; steps that context by one instruction
import "DPI-C" function int ak_model_retire(
  input int ctx,
  input int unsigned pc,
  input int unsigned insn,
  input int rd_we,
  input int rd,
  input int unsigned rd_value,
  input int mem_we,
  input int unsigned mem_addr,
  input int unsigned mem_strobe,
  input int unsigned mem_wdata
);

// Context state (ctx_state_e) and PC of the next instruction
import "DPI-C" function int ak_model_ctx_state(input int ctx);
import "DPI-C" function int unsigned ak_model_ctx_pc(input int ctx);

// Register x1 to x31 of a context
import "DPI-C" function int unsigned ak_model_reg(
  input int ctx,
  input int rd
);

// Fault record of a context: returns the cause, value through the output
import "DPI-C" function int ak_model_fault(
  input int ctx,
  output int unsigned pc,
  output int unsigned value
);

// -----------------------------------------------------------------------------
// Events, completions and aborts seen at the RTL
// -----------------------------------------------------------------------------

// Event from a source the model does not run (DETECT, WMARK, DMA, TIMER)
import "DPI-C" function void ak_model_event(
  input int group,
  input int ev
);

// Completion record written to a result slot; the model runs the job on its
// own banks and compares status and result words (2: unit not modelled)
import "DPI-C" function int ak_model_complete(
  input int unit,
  input int ctx,
  input int slot,
  input int status,
  input int unsigned result0,
  input int unsigned result1
);

// First cycle of an abort sequence (kill rises), cause as abort_cause_e
import "DPI-C" function int ak_model_abort(
  input int group,
  input int cause
);

// First cycle of an abort sequence that takes a set of groups at once, with
// each group's cause at its index
import "DPI-C" function int ak_model_abort_set(
  input int unsigned groups,
  input int causes[32]
);

// Restart of the group's contexts, after that cycle's retire records, for
// one group or for the set of groups of the sequence
import "DPI-C" function int ak_model_abort_end(input int group);
import "DPI-C" function int ak_model_abort_end_set(input int unsigned groups);

// -----------------------------------------------------------------------------
// Jobs, banks and capture
// -----------------------------------------------------------------------------

// Runs one job on the model banks outside any context, for unit testbenches;
// desc holds word 0 and word 1 of descriptors 0 to 3; returns cpl_status_e,
// or -1 when the model has no arithmetic for the unit
import "DPI-C" function int ak_model_run_job(
  input int unit,
  input int op,
  input int unsigned desc_mask,
  input int unsigned desc[8],
  input int unsigned param[4],
  output int unsigned result[2]
);

// System memory of the AXI subordinate, mirrored for DMA descriptors: the
// regions that answer OKAY (all, when none is declared), a 16-byte beat
// that answers SLVERR, and word writes and reads
import "DPI-C" function void ak_model_sysmem_region(
  input int unsigned base,
  input int unsigned bytes
);
import "DPI-C" function void ak_model_sysmem_error(input int unsigned addr);
import "DPI-C" function void ak_model_sysmem_write(
  input int unsigned addr,
  input int unsigned data
);
import "DPI-C" function int unsigned ak_model_sysmem_read(input int unsigned addr);

// Address sequence of one descriptor, read against the model banks; returns
// the count, or -(n+1) when element n is the first bounds fault
import "DPI-C" function int ak_model_agen(
  input  int unsigned word0,
  input  int unsigned word1,
  output int unsigned addr [2048]
);

// Result slot word (0 status, 1 and 2 results)
import "DPI-C" function int unsigned ak_model_result(
  input int ctx,
  input int slot,
  input int word
);

// Bank owner as {kind[6:5], id[4:0]} (own_kind_e, group or channel)
import "DPI-C" function int ak_model_bank_owner(input int bank);

// Owner of a bank as ak_mem shows it, coded as above, from the given edge
import "DPI-C" function void ak_model_owner_seen(
  input int bank,
  input int owner,
  input int unsigned edge_number
);

// Edge of the last DETECT that a capture channel posted
import "DPI-C" function int unsigned ak_model_detect_edge(input int channel);

// Gain words after an edge no later than the model's time, as GAIN packs them
import "DPI-C" function int unsigned ak_model_gain(input int unsigned at);

// Sample ports in one cycle with any strobe high: strobe mask and every
// port's 12-bit I and Q as presented, strobed or not
import "DPI-C" function void ak_model_sample_cycle(
  input int valid,
  input int i_value[5],
  input int q_value[5]
);

`endif
