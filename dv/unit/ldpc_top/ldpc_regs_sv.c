/* =============================================================================
 * ldpc_regs_sv.c : LDPC register header values for the top-level testbench
 * ============================================================================= */
#include <stdio.h>

#include "mzd_ldpc_regs.h"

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
    EMIT("IdValue", (MZD_LDPC_ID_MARK_VALUE << 16) | (MZD_LDPC_VERSION_MAJOR << 8)
                        | MZD_LDPC_VERSION_MINOR);
    EMIT("CtrlEnable", MZD_LDPC_CTRL_ENABLE);
    EMIT("OffsetReset", MZD_LDPC_OFFSET_RESET);
    EMIT("IterCapReset", MZD_LDPC_ITER_CAP_RESET);
    EMIT("StatusDesc", MZD_LDPC_STATUS_DESC);
    EMIT("StatusAll", MZD_LDPC_STATUS_MASK);
    /* a descriptor of every field at its top value, word by word */
    EMIT("DescWord0", MZD_LDPC_DESC_WORD0(0xFFFFu, 1u, 1u, 1u, 1u, 1u, 3u, 31u));
    EMIT("DescWord1", MZD_LDPC_DESC_WORD1(384u, 46u));
    EMIT("DescWord2", MZD_LDPC_DESC_WORD2(0x3FFFu, 0x7FFFu));
    EMIT("DescWord3", MZD_LDPC_DESC_WORD3(3u));
    EMIT("DescWord4", MZD_LDPC_DESC_WORD4(0x1FFFFu));
    return 0;
}
