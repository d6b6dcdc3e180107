// Top-level tests that close coverage

#pragma once

#include "tb_env.h"

namespace tb {

void test_cov_port_toggles(Env& env);
void test_cov_commit_cycles(Env& env);
void test_cov_bands_iterations(Env& env);
void test_cov_mcast_fanout(Env& env);
void test_cov_memory_positions(Env& env);
void test_cov_engine_iterations(Env& env);
void test_cov_free_list_positions(Env& env);
void test_cov_config_limits(Env& env);
void test_cov_free_list_skid(Env& env);
void test_cov_pause_at_issue(Env& env);

}  // namespace tb
