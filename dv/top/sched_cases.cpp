// Scoreboard cases at the top level. Each program overlaps steps only where
// the window allows it, and every result is compared with the model, which
// runs the program one instruction at a time.

std::vector<uint8_t> random_bytes(Env& env, size_t count) {
  std::vector<uint8_t> data(count);
  for (auto& value : data) value = static_cast<uint8_t>(env.random().next());
  return data;
}

void run_sched_job(Env& env, Layout& layout, uint32_t tag, unsigned seq, const std::vector<Instr>& program) {
  queue(env, layout, tag, seq, program);
  env.ring_doorbell();
  env.wait_idle(1000000);
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusOk, "job status");
  finish_checks(env);
}

// chunks of rows through one spill buffer: each chunk's STORE waits on its
// GEMM while the next chunk's LOAD starts, and the next GEMM overwrites the
// buffer once the STORE has read it, with the write responses still out
void test_sched_spill(Env& env) {
  bring_up(env);
  env.mem.settings.write_latency_min = 600;
  env.mem.settings.write_latency_max = 900;
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  std::vector<Instr> program;
  std::vector<PlacedGemm> placed;
  for (unsigned chunk = 0; chunk < 4; ++chunk) {
    GemmCase c = shaped_gemm(env, 16, 2 * unit, 2 * unit, false, false);
    SpadPlace place{0x40000 + 0x4000 * (chunk % 2), 0, 0x80000};
    placed.push_back(
        place_gemm_at(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, place, program));
  }

  // the first chunk read back from memory, behind its STORE
  const PlacedGemm& first = placed.front();
  unsigned pitch = first.y_pitch_mem;
  uint64_t copy = layout.outputs.take(16ull * pitch);
  program.push_back(instr_load(first.y_mem, 0xa0000, pitch, 16, pitch, pitch));
  program.push_back(instr_store(copy, 0xa0000, pitch, 16, pitch, pitch));
  program.push_back(instr_end());
  run_sched_job(env, layout, 0x15000, 16, program);
}

// a LOAD into the rows a GEMM writes waits for the GEMM, so the STORE behind
// it finds the loaded rows and none of the GEMM's
void test_sched_waw(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  std::vector<Instr> program;
  GemmCase c = shaped_gemm(env, 32, 4 * unit, 4 * unit, false, false);
  SpadPlace place{0x40000, 0, 0x60000};
  place_gemm_at(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, place, program, false);
  unsigned pitch = row_pitch(c.n);
  std::vector<uint8_t> data = random_bytes(env, 32ull * pitch);
  uint64_t source = layout.inputs.take(data.size());
  env.poke(source, data.data(), data.size());
  uint64_t target = layout.outputs.take(data.size());
  program.push_back(instr_load(source, 0x60000, pitch, 32, pitch, pitch));
  program.push_back(instr_store(target, 0x60000, pitch, 32, pitch, pitch));
  program.push_back(instr_end());
  run_sched_job(env, layout, 0x15100, 32, program);
  std::vector<uint8_t> stored(data.size());
  env.mem.memory.read(target, stored.data(), stored.size());
  env.report().check(stored == data, "the STORE found the GEMM's rows instead of the LOAD's");
}

// nine STOREs of rows that a slow LOAD brings fill the window behind it, and
// an independent LOAD and STORE at the end still run
void test_sched_full(Env& env) {
  bring_up(env);
  env.mem.settings.read_latency_min = 600;
  env.mem.settings.read_latency_max = 700;
  Layout layout;
  const unsigned bytes = 256, rows = 16;
  std::vector<uint8_t> data = random_bytes(env, bytes * rows);
  uint64_t source = layout.inputs.take(data.size());
  env.poke(source, data.data(), data.size());
  std::vector<Instr> program = {instr_load(source, 0x40000, bytes, rows, bytes, bytes)};
  std::vector<uint64_t> copies;
  for (unsigned i = 0; i < 9; ++i) {
    copies.push_back(layout.outputs.take(data.size()));
    program.push_back(instr_store(copies.back(), 0x40000, bytes, rows, bytes, bytes));
  }
  std::vector<uint8_t> other = random_bytes(env, bytes * rows);
  uint64_t other_source = layout.inputs.take(other.size());
  env.poke(other_source, other.data(), other.size());
  uint64_t other_target = layout.outputs.take(other.size());
  program.push_back(instr_load(other_source, 0x60000, bytes, rows, bytes, bytes));
  program.push_back(instr_store(other_target, 0x60000, bytes, rows, bytes, bytes));
  program.push_back(instr_end());
  run_sched_job(env, layout, 0x15200, rows, program);
  for (uint64_t copy : copies) {
    std::vector<uint8_t> stored(data.size());
    env.mem.memory.read(copy, stored.data(), stored.size());
    env.report().check(stored == data, "copy at 0x%" PRIx64 " differs from the loaded rows", copy);
  }
}
