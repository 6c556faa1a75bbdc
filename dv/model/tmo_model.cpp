#include "tmo_model.h"

#include "tmo_block_model.h"

namespace {
tmo::BlockModel &model() {
  static tmo::BlockModel instance;
  return instance;
}
}  // namespace

tmo::BlockModel &tmo_model_instance() { return model(); }

extern "C" {

void tmo_model_init(int cross_en, int adp_en) { model().init(cross_en != 0, adp_en != 0); }

void tmo_model_reset(void) { model().reset(); }

void tmo_model_adp_built(int built) { model().set_adp_built(built != 0); }

void tmo_model_adp_follow(int follow) { model().set_adp_follow(follow != 0); }

int tmo_model_adp_step(int step) { return model().adp_step(step); }

void tmo_model_edge(int tx_valid, uint64_t tx_data, int sync, int tx_on, int obs_valid, uint64_t obs_data) {
  model().edge(tx_valid != 0, tx_data, sync != 0, tx_on != 0, obs_valid != 0, obs_data);
}

int tmo_model_write(uint32_t addr, uint32_t data, uint32_t wstrb) { return model().write(addr, data, wstrb); }

uint32_t tmo_model_read(uint32_t addr, int *resp, int *exact) { return model().read(addr, resp, exact); }

int tmo_model_out(uint64_t *data) { return model().out(data) ? 1 : 0; }

int tmo_model_push_resp(int *resp) { return model().push_resp(resp) ? 1 : 0; }

int tmo_model_irq(void) { return model().irq() ? 1 : 0; }
}
