#include "cmp_model.h"

#include <bitset>

namespace cmp {

// Ring SECDED

namespace {

std::array<uint8_t, 32> ring_columns() {
  std::array<uint8_t, 32> columns{};
  int i = 0;
  for (int v = 0; v < 128 && i < 32; ++v)
    if (std::bitset<7>(v).count() == 3) columns[i++] = static_cast<uint8_t>(v);
  return columns;
}

const std::array<uint8_t, 32> kRingColumns = ring_columns();

}  // namespace

uint8_t ring_check_bits(uint32_t data) {
  uint8_t check = 0;
  for (int i = 0; i < 32; ++i)
    if ((data >> i) & 1) check ^= kRingColumns[i];
  return check;
}

int ring_syndrome_class(uint32_t data, uint8_t check) {
  const uint8_t syndrome = static_cast<uint8_t>((check ^ ring_check_bits(data)) & 0x7F);
  if (syndrome == 0) return 0;
  for (int j = 0; j < 7; ++j)
    if (syndrome == (1u << j)) return 1;
  for (uint8_t column : kRingColumns)
    if (syndrome == column) return 1;
  return 2;
}

// Model

Model::Model() { reset(); }

void Model::reset() {
  enable_ = false;
  channel_mask_ = 0xF;
  for (int c = 0; c < kChannels; ++c) apid_[c] = static_cast<uint16_t>(0x7E0 + c);
  holdoff_limit_ = 0;
  err_status_ = err_enable_ = evt_status_ = evt_enable_ = 0;
  counters_.clear();
  seq_.fill(0);
  state_ = InputState::Disabled;
  next_beat_ = 0;
  serial_ = 0;
  ring_wp_ = 0;
  pending_.clear();
  holdoff_count_ = 0;
  holdoff_reached_ = false;
}

void Model::count(uint32_t addr, uint32_t n) {
  uint32_t& c = counters_[addr];
  const uint64_t next = static_cast<uint64_t>(c) + n;
  c = next > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(next);
}

uint32_t Model::counter(uint32_t addr) const {
  auto it = counters_.find(addr);
  return it == counters_.end() ? 0 : it->second;
}

void Model::drop(int kind) {
  count(kRegDrop0 + 4 * kind);
  if (kind != kDropDisabled) err_status_ |= 1u << kErrMalformed;
}

// A descriptor beat in the waiting, idle or in-tile state (after any
// DESC_IN_TILE drop)
void Model::check_descriptor(const Beat& beat) {
  int kind = -1;
  if (beat.last)
    kind = kDropLastOnDescriptor;
  else if (desc_reserved(beat.data))
    kind = kDropReserved;
  else if (!((channel_mask_ >> desc_channel(beat.data)) & 1))
    kind = kDropChannelOff;
  if (kind >= 0) {
    drop(kind);
    state_ = InputState::Waiting;
    return;
  }
  open_ = Tile();
  open_.desc = beat.data;
  next_beat_ = 0;
  state_ = InputState::InTile;
}

void Model::beat(uint64_t edge, const Beat& beat) {
  switch (state_) {
    case InputState::Disabled:
      return;
    case InputState::Waiting:
      if (beat.user) check_descriptor(beat);
      return;
    case InputState::Idle:
      if (beat.user) {
        check_descriptor(beat);
      } else {
        drop(kDropNoDescriptor);
        state_ = InputState::Waiting;
      }
      return;
    case InputState::InTile:
      break;
  }

  if (beat.user) {
    drop(kDropDescInTile);
    check_descriptor(beat);
    return;
  }
  const uint32_t left = beat.data & 0xFFFF;
  const uint32_t right = beat.data >> 16;
  int kind = -1;
  if ((left | right) & 0xF000)
    kind = kDropPixelRange;
  else if (beat.last && next_beat_ < 127)
    kind = kDropEarlyLast;
  else if (next_beat_ == 127 && !beat.last)
    kind = kDropMissingLast;
  if (kind >= 0) {
    drop(kind);
    state_ = InputState::Waiting;
    return;
  }
  const int r = next_beat_ / 8;
  const int k = 2 * (next_beat_ % 8);
  open_.at(r, k) = static_cast<uint16_t>(left);
  open_.at(r, k + 1) = static_cast<uint16_t>(right);
  if (next_beat_ < 127) {
    ++next_beat_;
    return;
  }

  // tile complete
  Pending p;
  p.serial = serial_++;
  p.tile = open_;
  p.code = encode_tile(open_);
  p.crc = raw_crc(open_);
  p.ring_start = ring_wp_;
  p.last_beat_edge = edge;
  ring_wp_ = (ring_wp_ + static_cast<int>(p.code.words.size())) % kRingWords;
  pending_.push_back(p);
  count(kRegTilesAccepted);
  state_ = InputState::Idle;
}

void Model::write(uint32_t addr, uint32_t data) {
  if (addr & 3) return;
  switch (addr) {
    case kRegCtrl: {
      const bool enable = data & 1;
      if (enable_ && !enable) {
        if (state_ == InputState::InTile) drop(kDropDisabled);
        state_ = InputState::Disabled;
      } else if (!enable_ && enable) {
        state_ = InputState::Waiting;
      }
      enable_ = enable;
      return;
    }
    case kRegChannelMask: channel_mask_ = data & 0xF; return;
    case kRegHoldoffLimit: holdoff_limit_ = data & 0xFFFFFF; return;
    case kRegErrStatus: err_status_ &= ~(data & 0x7F); return;
    case kRegErrEnable: err_enable_ = data & 0x7F; return;
    case kRegEvtStatus: evt_status_ &= ~(data & 3); return;
    case kRegEvtEnable: evt_enable_ = data & 3; return;
    default: break;
  }
  if (addr >= kRegApid0 && addr < kRegApid0 + 4 * kChannels) apid_[(addr - kRegApid0) / 4] = data & 0x7FF;
}

ExpectedPacket Model::start_packet() {
  ExpectedPacket e;
  if (pending_.empty()) {
    errors_.push_back("a packet started with no tile waiting");
    return e;
  }
  const Pending p = pending_.front();
  pending_.pop_front();
  const int channel = desc_channel(p.tile.desc);
  e.serial = p.serial;
  e.last_beat_edge = p.last_beat_edge;
  e.channel = channel;
  e.tile = p.tile;

  Code code = p.code;
  if (p.parity_block >= 0) {
    code = encode_tile_with_parity_error(p.tile, p.parity_block, p.parity_values.data());
    e.parity = 1;
    e.poisoned = true;
  }
  if (p.entry_parity) {
    e.parity += 1;
    e.poisoned = true;
  }
  PacketFields f;
  f.desc = p.tile.desc;
  f.apid = apid_[channel];
  f.seq = static_cast<uint16_t>(seq_[channel]);
  f.raw_crc = p.crc;
  f.code_bits = code.bits;
  f.code_words = code.words;
  for (const auto& [word, bits] : p.ring_flips) {
    if (word < 0 || word >= static_cast<int>(f.code_words.size())) continue;
    const int weight = static_cast<int>(std::bitset<64>(bits).count());
    if (weight == 0) continue;
    const uint32_t data = f.code_words[word] ^ static_cast<uint32_t>(bits);
    const uint8_t check = ring_check_bits(f.code_words[word]) ^ static_cast<uint8_t>((bits >> 32) & 0x7F);
    if (ring_syndrome_class(data, check) == 1) {
      ++e.corrected;
    } else {
      ++e.uncorrectable;
      e.poisoned = true;
      f.code_words[word] = data;
    }
  }
  f.poisoned = e.poisoned;
  e.words = build_packet(f);
  seq_[channel] = (seq_[channel] + 1) % kSeqModulo;
  for (const BlockCode& piece : code.pieces) {
    if (piece.option == kZeroRun) {
      if (piece.block + piece.run == kBlocks)
        ++e.zero_runs_end;
      else
        ++e.zero_runs_inner;
    } else {
      ++e.option_counts[piece.option];
    }
  }
  return e;
}

void Model::packet_sent(const ExpectedPacket& packet) {
  count(kRegPacketsSent);
  count(kRegWordsSent, static_cast<uint32_t>(packet.words.size()));
  evt_status_ |= 1u << kEvtPacket;
  if (packet.corrected) {
    count(kRegRingCorrected, static_cast<uint32_t>(packet.corrected));
    err_status_ |= 1u << kErrCorrected;
  }
  if (packet.uncorrectable) {
    count(kRegRingUncorrectable, static_cast<uint32_t>(packet.uncorrectable));
    err_status_ |= 1u << kErrUncorrectable;
  }
  if (packet.parity) {
    count(kRegParityErrors, static_cast<uint32_t>(packet.parity));
    err_status_ |= 1u << kErrParity;
  }
  if (packet.poisoned) {
    count(kRegPoisoned);
    err_status_ |= 1u << kErrPoisoned;
  }
}

void Model::holdoff_edge(bool tvalid, bool tready, bool forced) {
  if (forced) return;
  if (!tvalid || tready) {
    holdoff_count_ = 0;
    holdoff_reached_ = false;
    return;
  }
  if (holdoff_reached_) return;
  ++holdoff_count_;
  if (holdoff_limit_ != 0 && holdoff_count_ == holdoff_limit_) {
    holdoff_reached_ = true;
    count(kRegHoldoffs);
    evt_status_ |= 1u << kEvtHoldoff;
  }
}

// Faults

bool Model::ring_owner(int addr, size_t& pending_index, int& word) const {
  for (size_t i = 0; i < pending_.size(); ++i) {
    const int n = static_cast<int>(pending_[i].code.words.size());
    const int offset = ((addr - pending_[i].ring_start) % kRingWords + kRingWords) % kRingWords;
    if (offset < n) {
      pending_index = i;
      word = offset;
      return true;
    }
  }
  return false;
}

void Model::ring_flip(int addr, uint64_t bits) {
  size_t index = 0;
  int word = 0;
  if (!ring_owner(addr, index, word)) {
    errors_.push_back("ring upset at address " + std::to_string(addr) + ", which holds no waiting word");
    return;
  }
  pending_[index].ring_flips[word] ^= bits;
}

void Model::ring_scrubbed(int addr) {
  size_t index = 0;
  int word = 0;
  if (!ring_owner(addr, index, word)) return;
  auto it = pending_[index].ring_flips.find(word);
  if (it == pending_[index].ring_flips.end()) return;
  const int weight = static_cast<int>(std::bitset<64>(it->second).count());
  if (weight != 1) return;
  // counted when the walk found it, as it would have been at sending
  count(kRegRingCorrected);
  err_status_ |= 1u << kErrCorrected;
  pending_[index].ring_flips.erase(it);
}

void Model::block_parity_error(size_t pending_index, int block, const std::array<uint16_t, 16>& stored) {
  Pending& p = pending_.at(pending_index);
  p.parity_block = block;
  p.parity_values = stored;
}

void Model::tmr_fix(int n) {
  count(kRegTmrFixes, static_cast<uint32_t>(n));
  err_status_ |= 1u << kErrTmr;
}

// Registers

Expect Model::read(uint32_t addr) const {
  Expect e;
  e.mask = 0xFFFFFFFF;
  if (addr & 3) return e;
  switch (addr) {
    case kRegId: e.value = kIdValue; return e;
    case kRegCtrl: e.value = enable_ ? 1 : 0; return e;
    case kRegChannelMask: e.value = channel_mask_; return e;
    case kRegStatus:
      // IDLE depends on the pipeline's timing; only ENABLE is certain
      e.value = enable_ ? 1 : 0;
      e.mask = ~2u;
      return e;
    case kRegHoldoffLimit: e.value = holdoff_limit_; return e;
    case kRegErrStatus: e.value = err_status_; return e;
    case kRegErrEnable: e.value = err_enable_; return e;
    case kRegEvtStatus: e.value = evt_status_; return e;
    case kRegEvtEnable: e.value = evt_enable_; return e;
    default: break;
  }
  if (addr >= kRegApid0 && addr < kRegApid0 + 4 * kChannels) {
    e.value = apid_[(addr - kRegApid0) / 4];
    return e;
  }
  if (addr >= kRegSeqCount0 && addr < kRegSeqCount0 + 4 * kChannels) {
    e.value = seq_[(addr - kRegSeqCount0) / 4];
    return e;
  }
  if ((addr >= kRegTilesAccepted && addr <= kRegHoldoffs) ||
      (addr >= kRegDrop0 && addr < kRegDrop0 + 4 * kDropKinds)) {
    e.value = counter(addr);
    return e;
  }
  e.value = 0;
  return e;
}

bool Model::irq_error() const { return (err_status_ & err_enable_) != 0; }
bool Model::irq_event() const { return (evt_status_ & evt_enable_) != 0; }

// Receiver

bool Receiver::word(uint32_t data, bool first, bool last) {
  if (first && !words_.empty()) {
    last_dropped_ = words_;
    words_.clear();
    ++dropped_;
  }
  words_.push_back(data);
  if (!last) return false;
  done_ = words_;
  words_.clear();
  return true;
}

}  // namespace cmp
