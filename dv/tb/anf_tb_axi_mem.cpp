// Testbench AXI4 memory storage

#include <cstdint>
#include <cstdlib>
#include <cstring>

#include "svdpi.h"

// Layout shared with dv/env/axi_mem.py, in 64-bit words
enum {
    PLAN_RANGES = 16,
    PLAN_WORDS = 2 + 3 * PLAN_RANGES,
    JOURNAL_ENTRIES = 1024,
    JOURNAL_WORDS = 2 + 2 * JOURNAL_ENTRIES,
};

typedef struct {
    int64_t bytes;
    int64_t lanes;
    int64_t data;
    int64_t read_plan[PLAN_WORDS];
    int64_t write_plan[PLAN_WORDS];
    int64_t read_journal[JOURNAL_WORDS];
    int64_t write_journal[JOURNAL_WORDS];
} anf_tb_mem_t;

// Plan: ranges in use, hits, then start, end and beats left (negative for every beat)
static int planned_fault(int64_t *plan, uint64_t addr)
{
    for (int64_t index = 0; index < plan[0] && index < PLAN_RANGES; index++) {
        int64_t *range = &plan[2 + 3 * index];
        if ((int64_t)addr >= range[0] && (int64_t)addr < range[1] && range[2] != 0) {
            if (range[2] > 0) {
                range[2]--;
            }
            plan[1]++;
            return 1;
        }
    }
    return 0;
}

// Journal: entries in use, entries lost, then address and length of each access
static void note(int64_t *journal, uint64_t addr, int64_t length)
{
    if (journal[0] >= JOURNAL_ENTRIES) {
        journal[1]++;
        return;
    }
    journal[2 + 2 * journal[0]] = (int64_t)addr;
    journal[3 + 2 * journal[0]] = length;
    journal[0]++;
}

extern "C" uint64_t anf_tb_mem_open(uint64_t bytes, uint32_t lanes)
{
    anf_tb_mem_t *memory = static_cast<anf_tb_mem_t *>(calloc(1, sizeof(anf_tb_mem_t)));
    uint8_t *data = static_cast<uint8_t *>(calloc(bytes, 1));
    if (memory == NULL || data == NULL) {
        abort();
    }
    memory->bytes = (int64_t)bytes;
    memory->lanes = lanes;
    memory->data = (int64_t)(uintptr_t)data;
    return (uint64_t)(uintptr_t)memory;
}

// Store the strobed bytes of one beat as runs, each checked against the plan.
// A run that hits a planted fault ends the beat, which returns 1.
extern "C" int anf_tb_mem_write(uint64_t handle, uint64_t addr, const svBitVecVal *data, const svBitVecVal *strobe)
{
    anf_tb_mem_t *memory = (anf_tb_mem_t *)(uintptr_t)handle;
    const uint8_t *bytes = (const uint8_t *)data;
    uint8_t *store = (uint8_t *)(uintptr_t)memory->data;
    int lane = 0;

    while (lane < memory->lanes) {
        if (!(strobe[lane / 32] >> (lane % 32) & 1)) {
            lane++;
            continue;
        }
        int start = lane;
        while (lane < memory->lanes && (strobe[lane / 32] >> (lane % 32) & 1)) {
            lane++;
        }
        uint64_t run = addr + (uint64_t)start;
        if (planned_fault(memory->write_plan, run)) {
            return 1;
        }
        for (int offset = start; offset < lane; offset++) {
            store[(addr + (uint64_t)offset) % (uint64_t)memory->bytes] = bytes[offset];
        }
        note(memory->write_journal, run, lane - start);
    }
    return 0;
}

// Load one beat. A planted fault returns 1 and zero data.
extern "C" int anf_tb_mem_read(uint64_t handle, uint64_t addr, svBitVecVal *data)
{
    anf_tb_mem_t *memory = (anf_tb_mem_t *)(uintptr_t)handle;
    uint8_t *bytes = (uint8_t *)data;
    const uint8_t *store = (const uint8_t *)(uintptr_t)memory->data;

    note(memory->read_journal, addr, memory->lanes);
    memset(bytes, 0, (size_t)memory->lanes);
    if (planned_fault(memory->read_plan, addr)) {
        return 1;
    }
    for (int offset = 0; offset < memory->lanes; offset++) {
        bytes[offset] = store[(addr + (uint64_t)offset) % (uint64_t)memory->bytes];
    }
    return 0;
}
