// ============================================================================
// zf_model_chain.cpp
// C interface to the receive and transmit chains
// ============================================================================

#include <algorithm>
#include <utility>
#include <vector>

#include "zf_model.h"
#include "zf_rx.h"
#include "zf_tx.h"

namespace {

zf::Receiver& receiver() {
  static zf::Receiver instance;
  return instance;
}

zf::Transmitter& transmitter() {
  static zf::Transmitter instance;
  return instance;
}

}  // namespace

// ============================================================================
// Receive path
// ============================================================================

extern "C" void zfm_rx_reset(void) { receiver().reset(); }

extern "C" void zfm_rx_config(int decode_en, int iterations, int descramble_en, int lof_time) {
  zf::RxConfig config;
  config.decode_en = decode_en ? 1 : 0;
  config.iterations = iterations;
  config.descramble_en = descramble_en ? 1 : 0;
  config.lof_time = lof_time & 0xFFFF;
  receiver().config(config);
}

extern "C" void zfm_rx_push(const svBitVecVal* word320) {
  zf::Word word;
  zf::word_from_sv(word320, word);
  receiver().push(word);
}

extern "C" int zfm_rx_pop(svBitVecVal* word320, int* sof, int* in_frame) {
  zf::Word word;
  if (!receiver().pop(word, *sof, *in_frame)) return 0;
  zf::word_to_sv(word, word320);
  return 1;
}

extern "C" int zfm_rx_status(int* in_frame, int* oof, int* lof, int* mfas_lock) {
  const zf::Aligner& aligner = receiver().aligner();
  *in_frame = aligner.in_frame() ? 1 : 0;
  *oof = aligner.in_frame() ? 0 : 1;
  *lof = aligner.lof() ? 1 : 0;
  *mfas_lock = aligner.mfas_locked() ? 1 : 0;
  return *in_frame | (*oof << 1) | (*lof << 2) | (*mfas_lock << 3);
}

extern "C" void zfm_rx_snapshot(void) { receiver().snapshot(); }

extern "C" unsigned zfm_rx_counter(int id) {
  if (id < 0 || id >= zf::CNT_NUM) return 0;
  return receiver().counter(id);
}

extern "C" int zfm_rx_blocks(void) { return static_cast<int>(receiver().blocks().size()); }

extern "C" int zfm_rx_block_info(int index, int* admitted, int* stop_reason, int* halves, int* flips,
                                 int* repeated_flip, int* first_word) {
  const std::vector<zf::BlockRecord>& blocks = receiver().blocks();
  if (index < 0 || index >= static_cast<int>(blocks.size())) return 0;
  const zf::BlockRecord& record = blocks[index];
  *admitted = record.admitted ? 1 : 0;
  *stop_reason = record.stop;
  *halves = record.halves;
  *flips = record.payload_flips();
  *repeated_flip = record.repeated_flip ? 1 : 0;
  *first_word = static_cast<int>(record.first_word);
  return record.stopped ? 1 : 2;
}

// Payload bits of a block flipped more than once, and the sum over them of
// half their flip count, rounded down. That sum is what every such bit adds
// to each corrected-bit counter beyond the input-output distance.
extern "C" int zfm_rx_block_repeats(int index, int* bits, int* excess) {
  const std::vector<zf::BlockRecord>& blocks = receiver().blocks();
  if (index < 0 || index >= static_cast<int>(blocks.size())) return 0;
  std::vector<std::pair<int, int>> flipped;
  for (const zf::Flip& flip : blocks[index].flips) {
    if (flip.p < zf::PAYLOAD_BITS) flipped.emplace_back(flip.row, flip.p);
  }
  std::sort(flipped.begin(), flipped.end());
  *bits = 0;
  *excess = 0;
  for (size_t first = 0; first < flipped.size();) {
    size_t last = first;
    while (last < flipped.size() && flipped[last] == flipped[first]) last++;
    int times = static_cast<int>(last - first);
    if (times > 1) {
      (*bits)++;
      *excess += times / 2;
    }
    first = last;
  }
  return blocks[index].stopped ? 1 : 2;
}

extern "C" int zfm_rx_block_lane(int index, int* lane, int* held, int* held_by_early_stop, int* last_chien) {
  const std::vector<zf::BlockRecord>& blocks = receiver().blocks();
  if (index < 0 || index >= static_cast<int>(blocks.size())) return 0;
  const zf::BlockRecord& record = blocks[index];
  *lane = record.lane;
  *held = record.held ? 1 : 0;
  *held_by_early_stop = record.held_by_early_stop ? 1 : 0;
  *last_chien = record.last_chien;
  return record.stopped ? 1 : 2;
}

// Flips of one macro class in one half of a block, or -1 if the block did
// not run that half
extern "C" int zfm_rx_half_class_flips(int index, int half, int macro_class) {
  const std::vector<zf::BlockRecord>& blocks = receiver().blocks();
  if (index < 0 || index >= static_cast<int>(blocks.size())) return -1;
  const zf::BlockRecord& record = blocks[index];
  if (half < 0 || half >= static_cast<int>(record.half_class_flips.size())) return -1;
  if (macro_class < 0 || macro_class >= zf::RX_MACROS) return -1;
  return record.half_class_flips[half][macro_class];
}

// ============================================================================
// Transmit path
// ============================================================================

extern "C" void zfm_tx_reset(void) { transmitter().reset(); }

extern "C" void zfm_tx_config(int scramble_en, int fec_en) { transmitter().config(scramble_en, fec_en); }

extern "C" void zfm_tx_push(const svBitVecVal* word320, int sof) {
  zf::Word word;
  zf::word_from_sv(word320, word);
  transmitter().push(word, sof);
}

extern "C" int zfm_tx_pop(svBitVecVal* word320) {
  zf::Word word;
  if (!transmitter().pop(word)) return 0;
  zf::word_to_sv(word, word320);
  return 1;
}
