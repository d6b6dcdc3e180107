// Top-level tests of the credit turn

#pragma once

#include "tb_env.h"

namespace tb {

void test_promo_scarce_credit(Env& env);
void test_turn_three_inputs(Env& env);
void test_turn_owner_flushed(Env& env);
void test_turn_promoted_ahead(Env& env);
void test_turn_mcast_last_credit(Env& env);
void test_turn_pool_one(Env& env);
void test_turn_pool_two(Env& env);
void test_turn_credits_plentiful(Env& env);
void test_turn_classes_share_pool(Env& env);
void test_turn_mcast_held_owner(Env& env);
void test_turn_unfunded_class(Env& env);
void test_turn_owner_pool_paused(Env& env);
void test_turn_owner_strict_wait(Env& env);
void test_turn_owner_strict_one_window(Env& env);

}  // namespace tb
