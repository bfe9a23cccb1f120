#include "en_regs.h"
#include <stddef.h>
_Static_assert(offsetof(struct en_record, handle) == 64, "handle");
_Static_assert(offsetof(struct en_record, crc) == 224, "crc");
_Static_assert(offsetof(struct en_record, format) == 32, "format");
_Static_assert(offsetof(struct en_record, l) == 33, "l");
_Static_assert(EN_C_CFG_LRC(12, 4, 2) == 0x0002040Cu, "cfg l");
_Static_assert(EN_C_CFG_L(EN_C_CFG_LRC(12, 4, 2)) == 2u && EN_C_CFG_M(0x0002040Cu) == 4u, "cfg fields");
_Static_assert(EN_P_TIER_FORMAT == 0x1000u, "tier format");
_Static_assert(EN_ARC_BUSY == 0x001Cu && EN_ARC_HFD_FILL == 0x10u && EN_ARC_HFD_OUTPUT == 0x40u,
               "archive busy");
_Static_assert(EN_BHDR_ARC(1ull << 30) == 1u && EN_BHDR_RAW(1ull << 30) == 0u, "archive bit");
_Static_assert(offsetof(struct en_cqe, result) == 16, "result");
_Static_assert(sizeof(struct en_sqe) == 64, "sqe");
_Static_assert(sizeof(struct en_cqe) == 32, "cqe");
_Static_assert(sizeof(struct en_record) == 320, "rec");
_Static_assert(sizeof(struct en_sgl_entry) == 16, "sgl");
_Static_assert(sizeof(struct en_scrub_entry) == 16, "scr");
int main(void){return 0;}
