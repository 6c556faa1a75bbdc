/* C interface of the bit-true transaction model, shared by the testbench (DPI-C) and the C++ harness. */
#ifndef TMO_MODEL_H
#define TMO_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Build and reset. */
void tmo_model_init(int cross_en, int adp_en);
void tmo_model_reset(void);

/* Adaptation side. With adp_en set, it is modelled only once this is called
   with 1, for a design whose top level has the adaptation units attached. */
void tmo_model_adp_built(int built);

/* The specification leaves open the clocks of some engine steps. With follow 0
   the model takes them on its own nominal clock counts; with follow 1 it holds
   each one until tmo_model_adp_step names it. */
void tmo_model_adp_follow(int follow);

/* The design took an open step in the clock that the current edge ends:
   0 the capture arm pulse, 1 the first coefficient write (eng_cf_we),
   2 the rise of eng_push_req. Call it after tmo_model_edge. Returns 0, or -1
   when the model does not expect that step. */
int tmo_model_adp_step(int step);

/* Per edge, in this order:
   1. tmo_model_edge with the stream inputs sampled at the edge;
   2. tmo_model_write / tmo_model_read for AXI4-Lite transfers accepted at the edge;
   3. tmo_model_out, tmo_model_push_resp and tmo_model_irq for what the block shows after it. */
void tmo_model_edge(int tx_valid, uint64_t tx_data, int sync, int tx_on,
                    int obs_valid, uint64_t obs_data);

/* Returns the response (0 OKAY, 2 SLVERR), or -1 when it follows a verdict
   (a SWAP_PUSH that reaches the queue). */
int tmo_model_write(uint32_t addr, uint32_t data, uint32_t wstrb);

/* Returns the expected read data, the value held in the clock after the accept
   edge; *resp gets the response, *exact is 0 when that value is not fixed to
   the clock (a coefficient written at the edge before, or STATUS, SWAP_STATUS or
   a saturation counter within two clocks of an event). */
uint32_t tmo_model_read(uint32_t addr, int *resp, int *exact);

/* Expected m_axis after the current edge: returns tvalid, *data gets tdata. */
int tmo_model_out(uint64_t *data);

/* Returns 1 when a push verdict was given at the current edge, with *resp. */
int tmo_model_push_resp(int *resp);

/* Expected irq level, settled: compare it at least two clocks after a change. */
int tmo_model_irq(void);

#ifdef __cplusplus
}
#endif

#endif
