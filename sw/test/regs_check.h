#ifndef REGS_CHECK_H
#define REGS_CHECK_H

#include <stdio.h>
#include <string.h>

#if !defined(PKG_TABLE) || !defined(PKG_ENTRY) || !defined(PKG_MAP)
#error "define PKG_TABLE, PKG_ENTRY and PKG_MAP before including regs_check.h"
#endif

#define COUNT(array) (sizeof(array) / sizeof((array)[0]))

struct named {
  const char *name;
  unsigned long value;
};

static int checks;
static int failures;

static void check(int condition, const char *what, unsigned long got, unsigned long expected) {
  checks++;
  if (!condition) {
    failures++;
    printf("FAIL %s: header 0x%lX, expected 0x%lX\n", what, got, expected);
  }
}

static void check_equal(const char *what, unsigned long got, unsigned long expected) {
  check(got == expected, what, got, expected);
}

/* PACKAGE LOOKUP */
static const PKG_ENTRY *package_entry(const char *name) {
  for (size_t i = 0; i < COUNT(PKG_TABLE); i++) {
    if (strcmp(PKG_TABLE[i].name, name) == 0) {
      return &PKG_TABLE[i];
    }
  }
  return NULL;
}

static unsigned long package_value(const char *name) {
  const PKG_ENTRY *entry = package_entry(name);
  check(entry != NULL, name, 0, 0);
  return entry ? entry->value : 0;
}

static unsigned long field_mask(unsigned long width, unsigned long shift) {
  if (width >= 8 * sizeof(unsigned long)) {
    return ~0ul << shift;
  }
  return ((1ul << width) - 1ul) << shift;
}

/* PACKAGE AGAINST HEADER */
static void check_names(const struct named *header, size_t count) {
  for (size_t i = 0; i < COUNT(PKG_TABLE); i++) {
    const PKG_ENTRY *entry = &PKG_TABLE[i];
    const struct named *found = NULL;
    if (entry->kind != PKG_MAP) {
      continue;
    }
    for (size_t j = 0; j < count; j++) {
      if (strcmp(header[j].name, entry->name) == 0) {
        found = &header[j];
      }
    }
    check(found != NULL, entry->name, 0, entry->value);
    if (found) {
      check_equal(entry->name, found->value, entry->value);
    }
  }
  for (size_t j = 0; j < count; j++) {
    const PKG_ENTRY *entry = package_entry(header[j].name);
    check(entry != NULL && entry->kind == PKG_MAP, header[j].name, header[j].value, 0);
  }
}

/* SUMMARY */
static int report(const char *program) {
  printf("%s: %d checks, %d failures\n", program, checks, failures);
  return failures ? 1 : 0;
}

#endif
