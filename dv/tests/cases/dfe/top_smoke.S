# =============================================================================
# top_smoke.S : store a word to DTCM, then spin
# =============================================================================

        .section .text
        .globl  _start
_start:
        lui     t0, 0x10
        li      t1, 0x5a17c0de
        sw      t1, 0(t0)
        lw      t2, 0(t0)
        addi    t2, t2, 1
        sw      t2, 4(t0)
        csrr    t3, mhartid
        sw      t3, 8(t0)
spin:
        j       spin
