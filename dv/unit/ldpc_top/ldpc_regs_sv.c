/* =============================================================================
 * ldpc_regs_sv.c : LDPC register header values for the top-level testbench
 * ============================================================================= */
#include <stdio.h>

#include "mzd_ldpc_regs.h"

#define ID_VALUE \
  ((MZD_LDPC_ID_MARK_VALUE << 16) | (MZD_LDPC_VERSION_MAJOR << 8) | MZD_LDPC_VERSION_MINOR)
#define STATUS_PROBE      0xA2B5C3D7u
#define STATUS_PROBE_HIGH 0xFFFF2A5Cu

#define EMIT(name, value) printf("  localparam logic [31:0] %s = 32'h%08X;\n", name, (unsigned)(value))

int main(void)
{
    EMIT("RegId", MZD_LDPC_ID);
    EMIT("RegBuild", MZD_LDPC_BUILD);
    EMIT("RegCtrl", MZD_LDPC_CTRL);
    EMIT("RegOffset", MZD_LDPC_OFFSET);
    EMIT("RegIterCap", MZD_LDPC_ITER_CAP);
    EMIT("RegStatus", MZD_LDPC_STATUS);
    EMIT("RegIrqEnable", MZD_LDPC_IRQ_ENABLE);
    EMIT("RegBlocks", MZD_LDPC_BLOCKS);
    EMIT("RegFailed", MZD_LDPC_FAILED);
    EMIT("RegIterations", MZD_LDPC_ITERATIONS);
    EMIT("RegDiscarded", MZD_LDPC_DISCARDED);
    EMIT("IdValue", ID_VALUE);
    EMIT("CtrlEnable", MZD_LDPC_CTRL_ENABLE);
    EMIT("OffsetReset", MZD_LDPC_OFFSET_RESET);
    EMIT("IterCapReset", MZD_LDPC_ITER_CAP_RESET);
    EMIT("StatusDesc", MZD_LDPC_STATUS_DESC);
    EMIT("StatusLength", MZD_LDPC_STATUS_LENGTH);
    EMIT("StatusBlock", MZD_LDPC_STATUS_BLOCK);
    EMIT("StatusAll", MZD_LDPC_STATUS_MASK);
    EMIT("OffsetMask", MZD_LDPC_OFFSET_MASK);
    EMIT("IterCapMask", MZD_LDPC_ITER_CAP_MASK);
    EMIT("BuildZmaxMask", MZD_LDPC_BUILD_ZMAX(0xFFFFFFFFu));
    EMIT("IdMark", MZD_LDPC_ID_MARK(ID_VALUE));
    EMIT("IdMajor", MZD_LDPC_ID_MAJOR(ID_VALUE));
    EMIT("IdMinor", MZD_LDPC_ID_MINOR(ID_VALUE));
    EMIT("CrcTypes", (MZD_LDPC_CRC_NONE << 0) | (MZD_LDPC_CRC_24A << 4) | (MZD_LDPC_CRC_24B << 8)
                         | (MZD_LDPC_CRC_16 << 12));
    EMIT("Dests", (MZD_LDPC_DEST_STATUS << 0) | (MZD_LDPC_DEST_SOFT << 4)
                      | (MZD_LDPC_DEST_HARQ << 8));
    /* the status accessors on one probe word pair */
    EMIT("StatusProbe0", STATUS_PROBE);
    EMIT("StatusProbe1", STATUS_PROBE_HIGH);
    EMIT("ProbeTag", MZD_LDPC_STAT_TAG(STATUS_PROBE));
    EMIT("ProbeIterations", MZD_LDPC_STAT_ITERATIONS(STATUS_PROBE));
    EMIT("ProbeParity", MZD_LDPC_STAT_PARITY(STATUS_PROBE));
    EMIT("ProbeCrcOk", MZD_LDPC_STAT_CRC_OK(STATUS_PROBE));
    EMIT("ProbeDesc", MZD_LDPC_STAT_DESC(STATUS_PROBE));
    EMIT("ProbeLength", MZD_LDPC_STAT_LENGTH(STATUS_PROBE));
    EMIT("ProbeK", MZD_LDPC_STAT_K(STATUS_PROBE_HIGH));
    /* a descriptor of every field at its top value, word by word */
    EMIT("DescWord0", MZD_LDPC_DESC_WORD0(0xFFFFu, 1u, 1u, 1u, 1u, 1u, 3u, 31u));
    EMIT("DescWord1", MZD_LDPC_DESC_WORD1(384u, 46u));
    EMIT("DescWord2", MZD_LDPC_DESC_WORD2(0x3FFFu, 0x7FFFu));
    EMIT("DescWord3", MZD_LDPC_DESC_WORD3(3u));
    EMIT("DescWord4", MZD_LDPC_DESC_WORD4(0x1FFFFu));
    return 0;
}
