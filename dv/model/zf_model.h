// ============================================================================
// zf_model.h
// C interface of the reference model
// ============================================================================

#ifndef ZF_MODEL_H
#define ZF_MODEL_H

#include <stdint.h>

// Same type as the simulator's svdpi.h, so both may be included
typedef uint32_t svBitVecVal;

#ifdef __cplusplus
extern "C" {
#endif

// ============================================================================
// Codecs and map
// ============================================================================

int zfm_inner_decode(const svBitVecVal* syn40, int iteration, svBitVecVal* pos40, int* count);
int zfm_outer_decode(const svBitVecVal* syn96, svBitVecVal* pos96, int* count, int* length);
void zfm_inner_syndromes(int count, const svBitVecVal* deg40, svBitVecVal* syn40);
void zfm_outer_syndromes(int count, const svBitVecVal* deg96, svBitVecVal* syn96);
void zfm_inner_increment(int degree, svBitVecVal* syn40);
void zfm_outer_increment(int degree, svBitVecVal* syn96);
int zfm_map_inner(int cw, int degree, int* row, int* p, int* outer_cw, int* outer_degree);
int zfm_map_outer(int cw, int degree, int* row, int* p, int* inner_cw, int* inner_degree);
int zfm_macro_class(int row, int p, int* word_in_block, int* piece, int* piece_bit);

// ============================================================================
// Receive path
// ============================================================================

void zfm_rx_reset(void);
void zfm_rx_config(int decode_en, int iterations, int descramble_en, int lof_time);
void zfm_rx_push(const svBitVecVal* word320);
int zfm_rx_pop(svBitVecVal* word320, int* sof, int* in_frame);
int zfm_rx_status(int* in_frame, int* oof, int* lof, int* mfas_lock);
void zfm_rx_snapshot(void);
unsigned zfm_rx_counter(int id);
int zfm_rx_blocks(void);
int zfm_rx_block_info(int index, int* admitted, int* stop_reason, int* halves, int* flips,
                      int* repeated_flip, int* first_word);
int zfm_rx_block_repeats(int index, int* bits, int* excess);
int zfm_rx_block_lane(int index, int* lane, int* held, int* held_by_early_stop, int* last_chien);
int zfm_rx_half_class_flips(int index, int half, int macro_class);

// ============================================================================
// Transmit path
// ============================================================================

void zfm_tx_reset(void);
void zfm_tx_config(int scramble_en, int fec_en);
void zfm_tx_push(const svBitVecVal* word320, int sof);
int zfm_tx_pop(svBitVecVal* word320);

#ifdef __cplusplus
}
#endif

#endif
