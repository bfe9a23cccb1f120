#include "en_regs.h"
#include <stddef.h>
_Static_assert(offsetof(struct en_record, handle) == 64, "handle");
_Static_assert(offsetof(struct en_record, crc) == 224, "crc");
_Static_assert(offsetof(struct en_cqe, result) == 16, "result");
_Static_assert(sizeof(struct en_sqe) == 64, "sqe");
_Static_assert(sizeof(struct en_cqe) == 32, "cqe");
_Static_assert(sizeof(struct en_record) == 320, "rec");
_Static_assert(sizeof(struct en_sgl_entry) == 16, "sgl");
_Static_assert(sizeof(struct en_scrub_entry) == 16, "scr");
int main(void){return 0;}
