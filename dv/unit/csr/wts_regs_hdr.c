/* Register header values for the testbench */

#include "wts_regs.h"

#include <string.h>

/* The simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

struct entry {
  const char *name;
  long long value;
};

#define ENTRY(name) {#name, (long long)(name)}

static const struct entry entries[] = {
#include "wts_regs_hdr_entries.h"
};

/* Look up a header value by name, -1 if the header lacks it */
long long wts_hdr_value(const char *name) {
  for (unsigned i = 0; i < sizeof(entries) / sizeof(entries[0]); i++) {
    if (strcmp(entries[i].name, name) == 0) return entries[i].value;
  }
  return -1;
}

int wts_hdr_count(void) { return (int)(sizeof(entries) / sizeof(entries[0])); }
/* Address helpers of the header */
long long wts_hdr_port_reg(int port, int reg) { return WTS_PORT_REG(port, reg); }
long long wts_hdr_class_reg(int port, int tc, int reg) { return WTS_CLASS_REG(port, tc, reg); }
long long wts_hdr_stat_drop(int port, int reason) { return WTS_STAT_DROP(port, reason); }
long long wts_hdr_stat_queue_drop(int port, int tc) { return WTS_STAT_QUEUE_DROP(port, tc); }
long long wts_hdr_stat_tx_overrun(int port, int tc) { return WTS_STAT_TX_OVERRUN(port, tc); }
long long wts_hdr_stat_filter(int filter, int counter) { return WTS_STAT_FILTER(filter, counter); }
long long wts_hdr_stat_frer(int index, int kind) { return WTS_STAT_FRER(index, kind); }
long long wts_hdr_tas_reg(int port, int reg) { return WTS_TAS_REG(port, reg); }
long long wts_hdr_sgate_reg(int gate, int reg) { return WTS_SGATE_REG(gate, reg); }

#ifdef __cplusplus
}
#endif
