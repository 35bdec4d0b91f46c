#include <cstring>
#include <map>
#include <vector>

#include "model.h"

namespace {

// flat memory of a few regions, enough for one job
class RegionMemory : public mk::MemoryView {
 public:
  void put(uint64_t base, std::vector<uint8_t> bytes) { regions_[base] = std::move(bytes); }

  void read(uint64_t address, uint8_t* data, size_t size) const override {
    for (size_t i = 0; i < size; i++) data[i] = byte(address + i);
  }

 private:
  uint8_t byte(uint64_t address) const {
    auto it = regions_.upper_bound(address);
    if (it == regions_.begin()) return 0;
    --it;
    const uint64_t offset = address - it->first;
    return offset < it->second.size() ? it->second[offset] : 0;
  }

  std::map<uint64_t, std::vector<uint8_t>> regions_;
};

constexpr uint64_t kTableBase = 0x10000000;
constexpr uint64_t kOffsetBase = 0x1000;
constexpr uint64_t kIndexBase = 0x100000;
constexpr uint64_t kWeightBase = 0x800000;
constexpr uint64_t kOutputBase = 0x2000000;
constexpr uint64_t kMomentumBase = 0x40000000;

}  // namespace

extern "C" int mk_pool_bag(uint32_t format, uint32_t pooling, uint32_t output_format, uint32_t dim, uint32_t pitch,
                           uint32_t count, const uint8_t* rows, const uint32_t* weights, uint8_t* out) {
  RegionMemory memory;
  mk::Model model(memory);
  model.set_table(0, mk::TableDescriptor::make(kTableBase, count, pitch, dim, format, false));
  memory.put(kTableBase, std::vector<uint8_t>(rows, rows + uint64_t(count) * pitch));

  std::vector<uint8_t> offsets(8, 0);
  for (int i = 0; i < 4; i++) offsets[4 + i] = static_cast<uint8_t>(count >> (8 * i));
  memory.put(kOffsetBase, offsets);
  std::vector<uint8_t> indices(4ull * count);
  std::vector<uint8_t> weight_bytes(4ull * count);
  for (uint32_t i = 0; i < count; i++) {
    std::memcpy(&indices[4 * i], &i, 4);
    std::memcpy(&weight_bytes[4 * i], &weights[i], 4);
  }
  memory.put(kIndexBase, indices);
  memory.put(kWeightBase, weight_bytes);

  mk::JobDescriptor d;
  d.control = mk::JobDescriptor::make_control(0, pooling, output_format, false, false, false);
  d.bags = 1;
  d.offset_base = kOffsetBase;
  d.index_base = kIndexBase;
  d.weight_base = kWeightBase;
  d.output_base = kOutputBase;
  d.output_stride = ((dim * mk::output_element_bytes(output_format)) + 3) / 4 * 4;

  const mk::JobPrediction p = model.predict(0, d);
  if (p.statuses.size() != 1 || *p.statuses.begin() != mk::kStatusOk || p.outputs.size() != 1) return -1;
  std::memcpy(out, p.outputs[0].bytes.data(), p.outputs[0].bytes.size());
  return 0;
}

extern "C" uint32_t mk_scatter_update(uint32_t table_format, uint32_t coefficient, uint32_t gradient, uint32_t value) {
  return mk::scatter_update(table_format, coefficient, gradient, value);
}

extern "C" uint32_t mk_scatter_element(uint32_t table_format, uint32_t gradient_format, uint32_t coefficient,
                                      uint32_t gradient, uint32_t value) {
  return mk::scatter_element(table_format, gradient_format, coefficient, gradient, value);
}

extern "C" uint32_t mk_scatter_coefficient(uint32_t pooling, uint32_t weight, uint32_t count) {
  return mk::scatter_coefficient(pooling, weight, count);
}

// runs one scatter-add job over a table of rows x pitch bytes, which it updates in place; each error is three
// words (kind, offset, size), kind 0 a read error in the table, 1 a read error in the gradients and 2 a write
// error in the table; returns the status, or -1 when the model allows more than one
extern "C" int mk_scatter_job(uint32_t format, uint32_t pooling, uint32_t gradient_format, uint32_t dim, uint32_t pitch,
                              uint32_t rows, uint8_t* table, uint32_t bags, const uint32_t* offsets,
                              const uint32_t* indices, const uint32_t* weights, const uint8_t* gradients,
                              uint32_t stride, uint32_t error_count, const uint64_t* errors, uint32_t* flagged) {
  RegionMemory memory;
  mk::Model model(memory);
  model.set_table(0, mk::TableDescriptor::make(kTableBase, rows, pitch, dim, format, false));
  memory.put(kTableBase, std::vector<uint8_t>(table, table + uint64_t(rows) * pitch));

  const uint32_t count = offsets[bags];
  std::vector<uint8_t> offset_bytes(4ull * (bags + 1));
  std::memcpy(offset_bytes.data(), offsets, offset_bytes.size());
  memory.put(kOffsetBase, offset_bytes);
  std::vector<uint8_t> index_bytes(4ull * count);
  std::vector<uint8_t> weight_bytes(4ull * count);
  std::memcpy(index_bytes.data(), indices, index_bytes.size());
  std::memcpy(weight_bytes.data(), weights, weight_bytes.size());
  memory.put(kIndexBase, index_bytes);
  memory.put(kWeightBase, weight_bytes);
  memory.put(kOutputBase, std::vector<uint8_t>(gradients, gradients + uint64_t(bags) * stride));

  for (uint32_t i = 0; i < error_count; i++) {
    mk::ErrorRange range;
    const uint64_t kind = errors[3 * i];
    range.base = (kind == 1 ? kOutputBase : kTableBase) + errors[3 * i + 1];
    range.size = errors[3 * i + 2];
    range.on_read = kind != 2;
    range.on_write = kind == 2;
    model.add_error(range);
  }

  mk::JobDescriptor d;
  d.control = mk::JobDescriptor::make_control(0, pooling, gradient_format, false, false, false, true);
  d.bags = bags;
  d.offset_base = kOffsetBase;
  d.index_base = kIndexBase;
  d.weight_base = kWeightBase;
  d.output_base = kOutputBase;
  d.output_stride = stride;

  const mk::JobPrediction p = model.predict(0, d);
  for (const mk::ScatterRow& row : p.scatter.rows)
    std::memcpy(table + (row.address - kTableBase), row.values.back().data(), row.values.back().size());
  if (flagged) *flagged = p.flagged_min;
  if (p.statuses.size() != 1) return -1;
  return static_cast<int>(*p.statuses.begin());
}

extern "C" uint32_t mk_adagrad_sum_of_squares(const uint32_t* g, uint32_t dim) {
  return mk::adagrad_sum_of_squares(g, dim);
}

extern "C" uint32_t mk_adagrad_momentum(uint32_t momentum, uint32_t sum_of_squares, uint32_t dim) {
  return mk::adagrad_momentum(momentum, sum_of_squares, dim);
}

extern "C" uint32_t mk_adagrad_step(uint32_t momentum, uint32_t lr, uint32_t eps) {
  return mk::adagrad_step(momentum, lr, eps);
}

extern "C" uint32_t mk_adagrad_element(uint32_t table_format, uint32_t step, uint32_t g, uint32_t value) {
  return mk::adagrad_element(table_format, step, g, value);
}

// runs one Adagrad job over a table of rows x pitch bytes and its momentum array, both updated in place, with
// errors as in mk_scatter_job and kind 3 a read error and kind 4 a write error in the momentum array; steps
// receives, for every run in order, its index, its number of contributing positions and whether it wrote;
// returns the status, or -1 when the model allows more than one
extern "C" int mk_adagrad_job(uint32_t format, uint32_t pooling, uint32_t gradient_format, uint32_t dim,
                              uint32_t pitch, uint32_t rows, uint8_t* table, uint32_t* momenta, uint32_t bags,
                              uint32_t positions, const uint32_t* indices, const uint32_t* bag_numbers,
                              const uint32_t* weights, const uint8_t* gradients, uint32_t stride, uint32_t lr,
                              uint32_t eps, uint32_t error_count, const uint64_t* errors, uint32_t* flagged,
                              uint32_t* run_count, uint32_t* steps) {
  RegionMemory memory;
  mk::Model model(memory);
  mk::TableDescriptor table_descriptor = mk::TableDescriptor::make(kTableBase, rows, pitch, dim, format, false);
  table_descriptor.set_momentum_base(kMomentumBase);
  model.set_table(0, table_descriptor);
  memory.put(kTableBase, std::vector<uint8_t>(table, table + uint64_t(rows) * pitch));
  std::vector<uint8_t> momentum_bytes(4ull * rows);
  std::memcpy(momentum_bytes.data(), momenta, momentum_bytes.size());
  memory.put(kMomentumBase, momentum_bytes);

  std::vector<uint8_t> index_bytes(4ull * positions);
  std::vector<uint8_t> bag_bytes(4ull * positions);
  std::vector<uint8_t> weight_bytes(4ull * positions);
  std::memcpy(index_bytes.data(), indices, index_bytes.size());
  std::memcpy(bag_bytes.data(), bag_numbers, bag_bytes.size());
  std::memcpy(weight_bytes.data(), weights, weight_bytes.size());
  memory.put(kIndexBase, index_bytes);
  memory.put(kOffsetBase, bag_bytes);
  memory.put(kWeightBase, weight_bytes);
  memory.put(kOutputBase, std::vector<uint8_t>(gradients, gradients + uint64_t(bags) * stride));

  for (uint32_t i = 0; i < error_count; i++) {
    mk::ErrorRange range;
    const uint64_t kind = errors[3 * i];
    range.base = (kind == 1 ? kOutputBase : kind >= 3 ? kMomentumBase : kTableBase) + errors[3 * i + 1];
    range.size = errors[3 * i + 2];
    range.on_read = kind != 2 && kind != 4;
    range.on_write = !range.on_read;
    model.add_error(range);
  }

  mk::JobDescriptor d;
  d.control = mk::JobDescriptor::make_control(0, pooling, gradient_format, false, false, false) | mk::kControlAdagrad;
  d.bags = bags;
  d.positions = positions;
  d.offset_base = kOffsetBase;
  d.index_base = kIndexBase;
  d.weight_base = kWeightBase;
  d.output_base = kOutputBase;
  d.output_stride = stride;
  d.lr = lr;
  d.eps = eps;

  const mk::JobPrediction p = model.predict(0, d);
  for (const mk::AdagradRow& row : p.adagrad.rows) {
    std::memcpy(table + (row.address - kTableBase), row.values.back().data(), row.values.back().size());
    momenta[row.index] = row.momenta.back();
  }
  if (flagged) *flagged = p.flagged_min;
  if (run_count) *run_count = static_cast<uint32_t>(p.adagrad.runs.size());
  if (steps)
    for (size_t k = 0; k < p.adagrad.runs.size(); k++) {
      const mk::AdagradRun& run = p.adagrad.runs[k];
      steps[3 * k] = static_cast<uint32_t>(run.index);
      steps[3 * k + 1] = run.contributing;
      steps[3 * k + 2] = run.writes;
    }
  if (p.statuses.size() != 1) return -1;
  return static_cast<int>(*p.statuses.begin());
}
