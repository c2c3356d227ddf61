/* =============================================================================
 * mzd_ldpc_regs.h : LDPC decoder register map for software
 * ============================================================================= */
#ifndef MZD_LDPC_REGS_H
#define MZD_LDPC_REGS_H

/* Registers, written per byte under WSTRB, with every field in byte 0 */
#define MZD_LDPC_ID               0x000u
#define MZD_LDPC_BUILD            0x004u
#define MZD_LDPC_CTRL             0x008u
#define MZD_LDPC_OFFSET           0x00Cu
#define MZD_LDPC_ITER_CAP         0x010u
#define MZD_LDPC_STATUS           0x014u
#define MZD_LDPC_IRQ_ENABLE       0x018u
#define MZD_LDPC_BLOCKS           0x020u
#define MZD_LDPC_FAILED           0x024u
#define MZD_LDPC_ITERATIONS       0x028u
#define MZD_LDPC_DISCARDED        0x02Cu

/* ID */
#define MZD_LDPC_ID_MARK_VALUE    0x4C44u
#define MZD_LDPC_ID_MARK(id)      (((id) >> 16) & 0xFFFFu)
#define MZD_LDPC_ID_MAJOR(id)     (((id) >> 8) & 0xFFu)
#define MZD_LDPC_ID_MINOR(id)     ((id) & 0xFFu)
#define MZD_LDPC_VERSION_MAJOR    0u
#define MZD_LDPC_VERSION_MINOR    1u

/* BUILD, CTRL, OFFSET, ITER_CAP */
#define MZD_LDPC_BUILD_ZMAX(b)    ((b) & 0x1FFu)
#define MZD_LDPC_CTRL_ENABLE      (1u << 0)
#define MZD_LDPC_OFFSET_MASK      0x7u
#define MZD_LDPC_OFFSET_RESET     2u
#define MZD_LDPC_ITER_CAP_MASK    0x1Fu
#define MZD_LDPC_ITER_CAP_RESET   31u

/* STATUS, write one to clear, and IRQ_ENABLE */
#define MZD_LDPC_STATUS_DESC      (1u << 0)
#define MZD_LDPC_STATUS_LENGTH    (1u << 1)
#define MZD_LDPC_STATUS_BLOCK     (1u << 2)
#define MZD_LDPC_STATUS_MASK      0x7u

/* Descriptor, the first beat of a packet, in 32-bit words */
#define MZD_LDPC_DESC_WORD0(tag, bg2, harq_in, harq_out, soft_out, early, crc, iterations) \
  (((tag) & 0xFFFFu) | (((bg2) & 1u) << 16) | (((harq_in) & 1u) << 17) |                 \
   (((harq_out) & 1u) << 18) | (((soft_out) & 1u) << 19) | (((early) & 1u) << 20) |      \
   (((crc) & 3u) << 21) | (((iterations) & 0x1Fu) << 24))
#define MZD_LDPC_DESC_WORD1(z, layers) (((z) & 0x1FFu) | (((layers) & 0x3Fu) << 16))
#define MZD_LDPC_DESC_WORD2(fillers, ncb) (((fillers) & 0x3FFFu) | (((ncb) & 0x7FFFu) << 16))
#define MZD_LDPC_DESC_WORD3(rv)           ((rv) & 3u)
#define MZD_LDPC_DESC_WORD4(e)            ((e) & 0x1FFFFu)

#define MZD_LDPC_CRC_NONE         0u
#define MZD_LDPC_CRC_24A          1u
#define MZD_LDPC_CRC_24B          2u
#define MZD_LDPC_CRC_16           3u

/* Output TDEST */
#define MZD_LDPC_DEST_STATUS      0u
#define MZD_LDPC_DEST_SOFT        1u
#define MZD_LDPC_DEST_HARQ        2u

/* Status beat, word 0 and word 1 */
#define MZD_LDPC_STAT_TAG(w0)         ((w0) & 0xFFFFu)
#define MZD_LDPC_STAT_ITERATIONS(w0)  (((w0) >> 16) & 0x1Fu)
#define MZD_LDPC_STAT_PARITY(w0)      (((w0) >> 21) & 1u)
#define MZD_LDPC_STAT_CRC_OK(w0)      (((w0) >> 22) & 1u)
#define MZD_LDPC_STAT_DESC(w0)        (((w0) >> 24) & 1u)
#define MZD_LDPC_STAT_LENGTH(w0)      (((w0) >> 25) & 1u)
#define MZD_LDPC_STAT_K(w1)           ((w1) & 0x3FFFu)

#endif
