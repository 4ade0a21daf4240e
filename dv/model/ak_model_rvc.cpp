// =============================================================================
// ak_model_rvc.cpp : compressed instruction expansion
// =============================================================================

#include "ak_model.h"

namespace ak {

namespace {

uint32_t bits(uint32_t value, int hi, int lo) { return (value >> lo) & ((1u << (hi - lo + 1)) - 1); }

int32_t sext(uint32_t value, int width) {
  uint32_t shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

uint32_t enc_i(int32_t imm, int rs1, int f3, int rd, int op) {
  return (static_cast<uint32_t>(imm) & 0xfff) << 20 | rs1 << 15 | f3 << 12 | rd << 7 | op;
}

uint32_t enc_s(int32_t imm, int rs2, int rs1, int f3, int op) {
  uint32_t u = static_cast<uint32_t>(imm);
  return bits(u, 11, 5) << 25 | rs2 << 20 | rs1 << 15 | f3 << 12 | bits(u, 4, 0) << 7 | op;
}

uint32_t enc_b(int32_t imm, int rs2, int rs1, int f3) {
  uint32_t u = static_cast<uint32_t>(imm);
  return bits(u, 12, 12) << 31 | bits(u, 10, 5) << 25 | rs2 << 20 | rs1 << 15 | f3 << 12 |
         bits(u, 4, 1) << 8 | bits(u, 11, 11) << 7 | 0x63;
}

uint32_t enc_j(int32_t imm, int rd) {
  uint32_t u = static_cast<uint32_t>(imm);
  return bits(u, 20, 20) << 31 | bits(u, 10, 1) << 21 | bits(u, 11, 11) << 20 | bits(u, 19, 12) << 12 |
         rd << 7 | 0x6f;
}

uint32_t enc_r(int f7, int rs2, int rs1, int f3, int rd, int op) {
  return f7 << 25 | rs2 << 20 | rs1 << 15 | f3 << 12 | rd << 7 | op;
}

}  // namespace

// -----------------------------------------------------------------------------
// RV32C to RV32I
// -----------------------------------------------------------------------------

uint32_t expand_compressed(uint16_t half, bool &legal) {
  const uint32_t c = half;
  const int quadrant = c & 3;
  const int funct3 = bits(c, 15, 13);
  const int rd = bits(c, 11, 7);
  const int rs2 = bits(c, 6, 2);
  const int rdp = 8 + bits(c, 4, 2);
  const int rs1p = 8 + bits(c, 9, 7);
  const int32_t imm6 = sext(bits(c, 12, 12) << 5 | bits(c, 6, 2), 6);
  legal = true;

  // quadrant 0
  if (quadrant == 0) {
    if (funct3 == 0) {
      uint32_t imm = bits(c, 10, 7) << 6 | bits(c, 12, 11) << 4 | bits(c, 5, 5) << 3 | bits(c, 6, 6) << 2;
      if (imm == 0) {
        legal = false;
        return 0;
      }
      return enc_i(imm, 2, 0, rdp, 0x13);
    }
    uint32_t imm = bits(c, 5, 5) << 6 | bits(c, 12, 10) << 3 | bits(c, 6, 6) << 2;
    if (funct3 == 2) return enc_i(imm, rs1p, 2, rdp, 0x03);
    if (funct3 == 6) return enc_s(imm, rdp, rs1p, 2, 0x23);
    legal = false;
    return 0;
  }

  // quadrant 1
  if (quadrant == 1) {
    int32_t jimm = sext(bits(c, 12, 12) << 11 | bits(c, 8, 8) << 10 | bits(c, 10, 9) << 8 | bits(c, 6, 6) << 7 |
                            bits(c, 7, 7) << 6 | bits(c, 2, 2) << 5 | bits(c, 11, 11) << 4 | bits(c, 5, 3) << 1,
                        12);
    int32_t bimm = sext(bits(c, 12, 12) << 8 | bits(c, 6, 5) << 6 | bits(c, 2, 2) << 5 | bits(c, 11, 10) << 3 |
                            bits(c, 4, 3) << 1,
                        9);
    switch (funct3) {
      case 0: return enc_i(imm6, rd, 0, rd, 0x13);
      case 1: return enc_j(jimm, 1);
      case 2: return enc_i(imm6, 0, 0, rd, 0x13);
      case 3:
        if (rd == 2) {
          int32_t imm = sext(bits(c, 12, 12) << 9 | bits(c, 4, 3) << 7 | bits(c, 5, 5) << 6 | bits(c, 2, 2) << 5 |
                                 bits(c, 6, 6) << 4,
                             10);
          if (imm == 0) break;
          return enc_i(imm, 2, 0, 2, 0x13);
        } else {
          if (imm6 == 0) break;
          return (static_cast<uint32_t>(imm6) << 12) | rd << 7 | 0x37;
        }
      case 4: {
        int funct2 = bits(c, 11, 10);
        int shamt = bits(c, 12, 12) << 5 | bits(c, 6, 2);
        if (funct2 == 0) {
          if (shamt & 32) break;
          return enc_i(shamt, rs1p, 5, rs1p, 0x13);
        }
        if (funct2 == 1) {
          if (shamt & 32) break;
          return enc_i(0x400 | shamt, rs1p, 5, rs1p, 0x13);
        }
        if (funct2 == 2) return enc_i(imm6, rs1p, 7, rs1p, 0x13);
        if (bits(c, 12, 12)) break;
        switch (bits(c, 6, 5)) {
          case 0: return enc_r(0x20, rdp, rs1p, 0, rs1p, 0x33);
          case 1: return enc_r(0, rdp, rs1p, 4, rs1p, 0x33);
          case 2: return enc_r(0, rdp, rs1p, 6, rs1p, 0x33);
          default: return enc_r(0, rdp, rs1p, 7, rs1p, 0x33);
        }
      }
      case 5: return enc_j(jimm, 0);
      case 6: return enc_b(bimm, 0, rs1p, 0);
      default: return enc_b(bimm, 0, rs1p, 1);
    }
    legal = false;
    return 0;
  }

  // quadrant 2
  if (quadrant == 2) {
    switch (funct3) {
      case 0: {
        int shamt = bits(c, 12, 12) << 5 | bits(c, 6, 2);
        if (shamt & 32) break;
        return enc_i(shamt, rd, 1, rd, 0x13);
      }
      case 2: {
        uint32_t imm = bits(c, 3, 2) << 6 | bits(c, 12, 12) << 5 | bits(c, 6, 4) << 2;
        if (rd == 0) break;
        return enc_i(imm, 2, 2, rd, 0x03);
      }
      case 4:
        if (!bits(c, 12, 12)) {
          if (rs2 == 0) {
            if (rd == 0) break;
            return enc_i(0, rd, 0, 0, 0x67);
          }
          return enc_r(0, rs2, 0, 0, rd, 0x33);
        }
        if (rs2 == 0) {
          if (rd == 0) return 0x00100073;
          return enc_i(0, rd, 0, 1, 0x67);
        }
        return enc_r(0, rs2, rd, 0, rd, 0x33);
      case 6: {
        uint32_t imm = bits(c, 8, 7) << 6 | bits(c, 12, 9) << 2;
        return enc_s(imm, rs2, 2, 2, 0x23);
      }
      default: break;
    }
  }
  legal = false;
  return 0;
}

}  // namespace ak
