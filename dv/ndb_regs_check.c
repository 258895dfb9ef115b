/* Firmware header against the register values of the specification */
#include "ndb_regs.h"

#define EXPECT(name, condition) typedef char name[(condition) ? 1 : -1]

EXPECT(id_reset, NDB_ID_RESET == 0x4E444246u);

/* Interrupt bits */
EXPECT(irq_link_err, NDB_IRQ_STATUS_CAS_LINK_ERR_MASK == 0x00010000u);
EXPECT(irq_fault, NDB_IRQ_STATUS_CAS_FAULT_MASK == 0x00020000u);
EXPECT(irq_enable, NDB_IRQ_ENABLE_ENABLE_MASK == 0x0003FFFFu);

/* Record timing */
EXPECT(apply_lead_addr, NDB_CAS_APPLY_LEAD == 0x714u);
EXPECT(apply_lead_reset, NDB_CAS_APPLY_LEAD_RESET == 96u);
EXPECT(apply_lead_mask, NDB_CAS_APPLY_LEAD_LEAD_MASK == 0x0000FFFFu);
EXPECT(timeout_addr, NDB_CAS_TIMEOUT == 0x718u);
EXPECT(timeout_reset, NDB_CAS_TIMEOUT_RESET == (224u << 16 | 112u));
EXPECT(timeout_merge_mask, NDB_CAS_TIMEOUT_MERGE_MASK == 0x0000FFFFu);
EXPECT(timeout_hold_mask, NDB_CAS_TIMEOUT_HOLD_MASK == 0xFFFF0000u);

/* Record counters */
EXPECT(rec_drop, NDB_CAS_REC_DROP_CNT == 0x76Cu);
EXPECT(stale, NDB_CAS_STALE_CNT == 0x770u);
EXPECT(disagree, NDB_CAS_DISAGREE_CNT == 0x774u);
EXPECT(merge_timeout, NDB_CAS_MERGE_TIMEOUT_CNT == 0x778u);
EXPECT(late_update, NDB_CAS_LATE_UPDATE_CNT == 0x77Cu);
EXPECT(hold_timeout, NDB_CAS_HOLD_TIMEOUT_CNT == 0x780u);
EXPECT(fault, NDB_CAS_FAULT_CNT == 0x784u);

int main(void) { return 0; }
