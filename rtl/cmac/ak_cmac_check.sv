// =============================================================================
// ak_cmac_check.sv : complex MAC job configuration check
// =============================================================================

module ak_cmac_check
  import ak_pkg::*;
  import ak_cmac_pkg::*;
(
    input  logic   [    OP_W-1:0] i_op,
    input  logic   [         7:0] i_param,
    input  logic   [NUM_DESC-1:0] i_desc_valid,
    input  sdesc_t [NUM_DESC-1:0] i_desc,
    output logic                  o_ok
);

  function automatic logic [COUNT_W-1:0] full_count(input logic [COUNT_W-1:0] count);
    return (count == '0) ? COUNT_W'(BANK_WORDS) : count;
  endfunction

  // A job that fails the check would wait for a stream that never comes, or
  // leave a written port short of its count, so it completes at once with
  // CST_ERROR instead.
  sdesc_t               cfg_a;
  sdesc_t               cfg_b;
  sdesc_t               cfg_d;
  logic   [COUNT_W-1:0] count_a;
  logic   [COUNT_W-1:0] count_b;
  logic   [COUNT_W-1:0] count_d;
  logic   [COUNT_W-1:0] points;
  logic   [ STEP_W-1:0] step_a;
  logic   [ STEP_W-1:0] step_b;

  always_comb begin
    cfg_a   = i_desc[CPORT_A];
    cfg_b   = i_desc[CPORT_B];
    cfg_d   = i_desc[CPORT_D];
    count_a = full_count(cfg_a.count);
    count_b = full_count(cfg_b.count);
    count_d = full_count(cfg_d.count);
    points  = 11'd16 << (2 * i_param[1:0]);
    step_a  = {4'd0, 1'b1, 3'd0, 3'(i_param[1:0] + 2'd2)};
    step_b  = {4'd0, 1'b0, 3'd0, 3'(i_param[1:0] + 2'd2)};

    case (i_op)
      CMAC_OP_FFT: begin
        o_ok = (i_desc_valid == 4'b0011) && (cfg_a.dir == DIR_READ)
          && (cfg_b.dir == DIR_WRITE) && (count_a == points) && (count_b == points)
          && (cfg_b.mode == AM_FFT) && (cfg_b.step == step_b)
          && ((cfg_a.base & (points[WORD_AW-1:0] - 1'b1)) == '0)
          && ((cfg_b.base & (points[WORD_AW-1:0] - 1'b1)) == '0)
          && (i_param[3] ? (cfg_a.mode == AM_LINEAR)
                                    : ((cfg_a.mode == AM_FFT) && (cfg_a.step == step_a)));
      end
      CMAC_OP_DOT: begin
        o_ok = (i_desc_valid == 4'b0011) && (cfg_a.dir == DIR_READ)
          && (cfg_b.dir == DIR_READ) && (count_b >= count_a);
      end
      CMAC_OP_CORR: begin
        o_ok = (i_desc_valid == 4'b0111) && (cfg_a.dir == DIR_READ)
          && (cfg_b.dir == DIR_READ) && (cfg_d.dir == DIR_WRITE) && (cfg_a.mode == AM_LINEAR)
          && (count_a == count_b);
      end
      CMAC_OP_VMUL: begin
        o_ok = (i_desc_valid == 4'b0111) && (cfg_a.dir == DIR_READ)
          && (cfg_b.dir == DIR_READ) && (cfg_d.dir == DIR_WRITE) && (count_b >= count_a);
        case (i_param[7:6])
          CMAC_SUM_NONE: o_ok = o_ok && (count_d == count_a);
          CMAC_SUM_PAIR: o_ok = o_ok && !count_a[0] && (count_d == (count_a >> 1));
          CMAC_SUM_QUAD: o_ok = o_ok && (count_a[1:0] == 2'd0) && (count_d == (count_a >> 2));
          default: o_ok = 1'b0;
        endcase
      end
      CMAC_OP_MATVEC: begin
        o_ok = (i_desc_valid == 4'b0111) && (cfg_a.dir == DIR_READ)
          && (cfg_b.dir == DIR_READ) && (cfg_d.dir == DIR_WRITE) && (count_b == 11'd16)
          && (count_d == count_a);
      end
      default: o_ok = 1'b0;
    endcase
  end

  // Bank and window fields belong to ak_mem
  logic unused_cfg;
  assign unused_cfg = ^{cfg_a.bank, cfg_a.hi, cfg_a.lo, cfg_b.bank, cfg_b.hi, cfg_b.lo, cfg_d,
                        i_desc[NUM_DESC-1], i_param[5:4], i_param[2]};

endmodule
