/* Sparse memory, expected and float images */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "vol_memory.h"

#define PAGE_BITS 12
#define PAGE_SIZE (1u << PAGE_BITS)
#define BUCKETS 4096u

typedef struct page {
  uint64_t key;
  struct page *next;
  uint8_t bytes[PAGE_SIZE];
  uint8_t valid[PAGE_SIZE];
  double values[PAGE_SIZE];
} page_t;

typedef struct {
  page_t *bucket[BUCKETS];
} store_t;

static store_t mem_store;
static store_t exp_store;
static store_t float_store;

static void store_clear(store_t *s)
{
  unsigned i;
  for (i = 0; i < BUCKETS; i++) {
    page_t *p = s->bucket[i];
    while (p) {
      page_t *next = p->next;
      free(p);
      p = next;
    }
    s->bucket[i] = 0;
  }
}

static page_t *store_page(store_t *s, uint64_t addr, int create)
{
  uint64_t key = addr >> PAGE_BITS;
  unsigned h = (unsigned)((key * 0x9E3779B97F4A7C15ull) >> 52) % BUCKETS;
  page_t *p;

  for (p = s->bucket[h]; p; p = p->next) {
    if (p->key == key) {
      return p;
    }
  }
  if (!create) {
    return 0;
  }
  p = (page_t *)calloc(1, sizeof(page_t));
  if (!p) {
    abort();
  }
  p->key = key;
  p->next = s->bucket[h];
  s->bucket[h] = p;
  return p;
}

/* Memory image */

void vol_mem_clear(void)
{
  store_clear(&mem_store);
}

void vol_mem_wr(uint64_t addr, uint8_t data)
{
  store_page(&mem_store, addr, 1)->bytes[addr & (PAGE_SIZE - 1)] = data;
}

uint8_t vol_mem_rd(uint64_t addr)
{
  page_t *p = store_page(&mem_store, addr, 0);
  return p ? p->bytes[addr & (PAGE_SIZE - 1)] : 0;
}

void vol_mem_wr_block(uint64_t addr, const uint8_t *data, uint64_t n)
{
  uint64_t i;
  for (i = 0; i < n; i++) {
    vol_mem_wr(addr + i, data[i]);
  }
}

void vol_mem_rd_block(uint64_t addr, uint8_t *data, uint64_t n)
{
  uint64_t i;
  for (i = 0; i < n; i++) {
    data[i] = vol_mem_rd(addr + i);
  }
}

/* Expected image */

void vol_exp_clear(void)
{
  store_clear(&exp_store);
}

void vol_exp_wr(uint64_t addr, uint8_t data)
{
  page_t *p = store_page(&exp_store, addr, 1);
  p->bytes[addr & (PAGE_SIZE - 1)] = data;
  p->valid[addr & (PAGE_SIZE - 1)] = 1;
}

int vol_exp_rd(uint64_t addr)
{
  page_t *p = store_page(&exp_store, addr, 0);
  if (!p || !p->valid[addr & (PAGE_SIZE - 1)]) {
    return -1;
  }
  return p->bytes[addr & (PAGE_SIZE - 1)];
}

void vol_exp_rd_block(uint64_t addr, int16_t *data, uint64_t n)
{
  uint64_t i;
  for (i = 0; i < n; i++) {
    data[i] = (int16_t)vol_exp_rd(addr + i);
  }
}

/* Float image */

void vol_expf_clear(void)
{
  store_clear(&float_store);
}

void vol_expf_wr(uint64_t addr, double value)
{
  page_t *p = store_page(&float_store, addr, 1);
  p->values[addr & (PAGE_SIZE - 1)] = value;
  p->valid[addr & (PAGE_SIZE - 1)] = 1;
}

double vol_expf_rd(uint64_t addr)
{
  page_t *p = store_page(&float_store, addr, 0);
  if (!p || !p->valid[addr & (PAGE_SIZE - 1)]) {
    return NAN;
  }
  return p->values[addr & (PAGE_SIZE - 1)];
}

void vol_expf_rd_block(uint64_t addr, double *data, uint64_t n)
{
  uint64_t i;
  for (i = 0; i < n; i++) {
    data[i] = vol_expf_rd(addr + i);
  }
}

/* Typed reads */

int64_t vol_mem_s16(uint64_t addr)
{
  return (int16_t)(uint16_t)(vol_mem_rd(addr) | (vol_mem_rd(addr + 1) << 8));
}

int64_t vol_mem_u16(uint64_t addr)
{
  return (uint16_t)(vol_mem_rd(addr) | (vol_mem_rd(addr + 1) << 8));
}

vol_cplx_t vol_mem_cplx(uint64_t addr)
{
  vol_cplx_t c;
  c.re = vol_mem_s16(addr);
  c.im = vol_mem_s16(addr + 2);
  return c;
}
