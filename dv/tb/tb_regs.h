// Register access for the top-level tests

#pragma once

#include "tb_bench.h"
#include "tb_case.h"

namespace tb {

bool read_reg(Bench &bench, int die, uint32_t addr, uint32_t &value);
bool write_reg(Bench &bench, int die, uint32_t addr, uint32_t value);
bool check_id(Bench &bench, int die);
bool set_weights(Bench &bench, int die, int message_weight, int stream_weight);
bool set_low_latency(Bench &bench, int die, bool enable, int message_class);
bool apply_ratio(Bench &bench, int die, int p, int q);
bool check_counters(Bench &bench, bool error_free);
bool timeouts_exact(Bench &bench, int die, uint32_t replays, uint32_t timeouts);
bool check_remote_credits(Bench &bench, int die);
bool test_link_en_clear(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_fabric_reset_ratio(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_sync_link_reset(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_sync_after_reset(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);

}  // namespace tb
